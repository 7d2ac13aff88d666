#!/usr/bin/env bash
# Rate-switch unit test over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/rs}
seeds=${RS_SEEDS:-"1 2 3 4"}
mkdir -p "$build"
cd "$root"

obj="$build/obj"
verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -j 2 -Irtl/include -f rtl/rs.f lint/verilator.vlt dv/unit/rs/tb_msl_rate_switch.sv \
  --top-module tb_msl_rate_switch --Mdir "$obj" -o tb >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

total_passed=0
total_failed=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
    echo "seed $seed: $(grep -E '^[0-9]+ passed' "$log")"
    total_passed=$((total_passed + 1))
  else
    echo "seed $seed failed, see $log"
    grep -m 5 -E "%Error|ERROR|FAIL" "$log" || tail -5 "$log"
    total_failed=$((total_failed + 1))
  fi
done
echo "$total_passed passed, $total_failed failed"
[[ $total_failed -eq 0 ]]
