#!/usr/bin/env bash
# Loop-engine and measurement unit tests over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/loop}
seeds=${LOOP_SEEDS:-"1 2 3 4"}
benches=${LOOP_BENCHES:-"msl_loop_engine msl_meas msl_meas_load msl_loop_race msl_meas_switch"}
mkdir -p "$build"
cd "$root"

failed=0
for bench in $benches; do
  obj="$build/obj_$bench"
  verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
    -j "$(nproc)" -Irtl/include -f rtl/loop.f lint/verilator.vlt \
    dv/unit/loop/tb_open_loop_forward.sv "dv/unit/loop/tb_$bench.sv" dv/unit/loop/tb_loop_dpi.cpp --top-module "tb_$bench" \
    --Mdir "$obj" -o tb >"$build/build_$bench.log" 2>&1 || {
    tail -40 "$build/build_$bench.log"
    exit 1
  }

  for seed in $seeds; do
    log="$build/${bench}_seed_$seed.log"
    if "$obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
      grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
      echo "$bench $(grep -E '^[0-9]+ passed' "$log")"
    else
      echo "$bench seed $seed failed, see $log"
      grep -m 5 -E "%Error|ERROR|FAIL" "$log" || tail -5 "$log"
      failed=1
    fi
  done
done
exit "$failed"
