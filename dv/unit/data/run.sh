#!/usr/bin/env bash
# Data-extraction unit test over fixed seeds
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/data}
seeds=${DATA_SEEDS:-"1 2 3"}
mkdir -p "$build"
cd "$root"

obj="$build/obj_msl_data"
verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -j 2 -Irtl/include -f rtl/data.f rtl/host/msl_host_pkg.sv \
  rtl/host/msl_dma_writer.sv lint/verilator.vlt dv/unit/data/tb_msl_data.sv \
  dv/unit/data/tb_data.cpp --top-module tb_msl_data --Mdir "$obj" -o tb \
  >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  exit 1
}

failed=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$obj/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q "^PASS seed $seed\$" "$log" && ! grep -q -E "%Error|ERROR" "$log"; then
    echo "msl_data $(grep -E '^[0-9]+ passed' "$log")"
  else
    echo "msl_data seed $seed failed, see $log"
    grep -m 8 -E "%Error|ERROR|FAIL" "$log" || tail -5 "$log"
    failed=1
  fi
done
exit "$failed"
