#!/usr/bin/env bash
# Power-controller unit test over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/pwr}
seeds=${PWR_SEEDS:-"1 2 3 4 5 6 7 8"}
mkdir -p "$build"
cd "$root"

obj="$build/obj"
verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -j 2 -Irtl/include rtl/common/msl_clock_gate.sv -f rtl/pwr.f lint/verilator.vlt dv/unit/pwr/tb_msl_pwr.sv \
  dv/unit/pwr/tb_rng.cpp --top-module tb_msl_pwr --Mdir "$obj" -o tb >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

passed=0
failed=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
    grep -E "^seed $seed:" "$log"
    echo "msl_pwr seed $seed: $(grep -E '^[0-9]+ passed' "$log")"
    passed=$((passed + 1))
  else
    echo "msl_pwr seed $seed failed, see $log"
    grep -m 8 -E "%Error|ERROR|FAIL" "$log" || tail -5 "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[[ "$failed" -eq 0 ]]
