#!/usr/bin/env bash
# Front-end port, sample ring, AGC and stream monitor unit test over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/fe/ring}
seeds=${RING_SEEDS:-"1 2 3 4 5 6 7 8"}
mkdir -p "$build"
cd "$root"

verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -j "${RING_JOBS:-$(nproc)}" -Irtl/include rtl/msl_pkg.sv -f rtl/common.f -f rtl/fe.f lint/verilator.vlt \
  dv/unit/ring/tb_msl_fe_ring.sv --top-module tb_msl_fe_ring \
  --Mdir "$build/obj" -o tb >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  exit 1
}

failed=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$build/obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
    grep -E "^seed $seed:.*words|passed, " "$log" | tr '\n' ' '
    echo
  else
    echo "seed $seed failed, see $log"
    grep -m 5 -E "%Error|ERROR|FAIL|passed" "$log" || tail -5 "$log"
    failed=1
  fi
done
exit "$failed"
