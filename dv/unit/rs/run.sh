#!/usr/bin/env bash
# Rate-switch unit tests over fixed seeds: the switch unit, and the front-end port with the ring
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/rs}
seeds=${RS_SEEDS:-"1 2 3 4"}
benches=${RS_BENCHES:-"msl_rate_switch msl_fe_switch"}
mkdir -p "$build"
cd "$root"

declare -A sources=(
  [msl_rate_switch]="-f rtl/rs.f"
  [msl_fe_switch]="rtl/msl_pkg.sv -f rtl/common.f -f rtl/fe.f"
)

total_passed=0
total_failed=0
for bench in $benches; do
  obj="$build/obj_$bench"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
    -j 2 -Irtl/include ${sources[$bench]} lint/verilator.vlt "dv/unit/rs/tb_$bench.sv" \
    --top-module "tb_$bench" --Mdir "$obj" -o tb >"$build/build_$bench.log" 2>&1; then
    tail -40 "$build/build_$bench.log"
    echo "$bench build failed"
    total_failed=$((total_failed + 1))
    continue
  fi

  for seed in $seeds; do
    log="$build/${bench}_seed_$seed.log"
    if "$obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
      grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
      echo "$bench seed $seed: $(grep -E '^[0-9]+ passed' "$log")"
      total_passed=$((total_passed + 1))
    else
      echo "$bench seed $seed failed, see $log"
      grep -m 5 -E "%Error|ERROR|FAIL" "$log" || tail -5 "$log"
      total_failed=$((total_failed + 1))
    fi
  done
done
echo "$total_passed passed, $total_failed failed"
[[ $total_failed -eq 0 ]]
