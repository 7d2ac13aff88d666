#!/usr/bin/env bash
# Scheduler unit test over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/sched}
seeds=${SCHED_SEEDS:-"1 2 3 4"}
cd "$root"

# The propagation unit is the RTL one, or the testbench stand-in with SCHED_PROP=model
if [[ ${SCHED_PROP:-rtl} == model ]]; then
  mapfile -t sched_files < <(grep -v -E 'msl_sched_prop(_div)?\.sv' rtl/sched.f)
  sched_files+=(dv/unit/sched/tb_sched_prop_model.sv)
  build=$build-model
else
  mapfile -t sched_files < rtl/sched.f
fi
mkdir -p "$build"
echo "propagation unit: ${SCHED_PROP:-rtl}"

verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -j 2 -Irtl/include -f rtl/common.f rtl/msl_pkg.sv dv/unit/sched/tb_prop_ref_pkg.sv \
  "${sched_files[@]}" lint/verilator.vlt \
  dv/unit/sched/tb_msl_sched.sv dv/unit/sched/tb_rng.cpp --top-module tb_msl_sched \
  --Mdir "$build/obj" -o tb >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  exit 1
}

failed=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$build/obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
    grep -E "^seed $seed:|passed" "$log"
  else
    echo "seed $seed failed, see $log"
    grep -m 8 -E "%Error|ERROR|FAIL|passed" "$log" || tail -5 "$log"
    failed=1
    # The first failing seed ends the run, so a planted fault is reported within the time-out
    break
  fi
done
exit "$failed"
