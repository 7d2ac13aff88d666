#!/usr/bin/env bash
# Shared 32 x 32 multiplier test over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/mul}
seeds=${MUL_SEEDS:-"1 2"}
mkdir -p "$build"
cd "$root"

verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -j 2 -Irtl/include rtl/common/msl_mul32.sv lint/verilator.vlt dv/unit/mul/tb_msl_mul32.sv \
  --top-module tb_msl_mul32 --Mdir "$build/obj" -o tb >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

total_passed=0
total_failed=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  "$build/obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 || true
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1 || true)
  if [[ -n "$line" ]] && grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
    echo "seed $seed: $line"
    total_passed=$((total_passed + ${line%% passed*}))
  else
    echo "seed $seed failed, see $log"
    grep -m 8 -E "%Error|ERROR|FAIL" "$log" || tail -5 "$log"
    total_failed=$((total_failed + 1))
  fi
done
echo "$total_passed passed, $total_failed failed"
[[ "$total_failed" == "0" ]]
