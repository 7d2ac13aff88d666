#!/usr/bin/env bash
# Runs one top-level test: run_top.sh <test> [plusargs...]
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
test=$1
shift
# MSL_TB_BUILD picks another build folder
out=${MSL_TB_BUILD:-$repo/build/tb/top}
binary=$out/msl_tb

if [[ ! -f "$repo/rtl/msl_top.sv" ]]; then
  echo "FAIL $test: rtl/msl_top.sv does not exist"
  exit 1
fi

# Rebuild when any source is newer than the executable; the lock keeps parallel runs from racing
mkdir -p "$out"
(
  flock 9
  if [[ ! -x "$binary" ]] || [[ -n "$(find "$repo/rtl" "$repo/dv/tb" "$repo/dv/tests" "$repo/dv/model" "$repo/dv/synth" \
        "$repo/include" -newer "$binary" \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.h' \) \
        -print -quit)" ]]; then
    "$repo/dv/tb/build.sh" "$out" > /dev/null || { echo "FAIL $test: testbench build failed"; exit 1; }
  fi
) 9> "$out/.lock"

# Coverage file in the test's own folder, so parallel tests do not share one
data=${TEST_BUILD:-$out}
mkdir -p "$data"
rm -f "$data/coverage.dat"

cd "$out"
# Arguments come first, so that a +seed= given to run.sh wins over the default
exec "$binary" +test="$test" "$@" +seed=1 +verilator+rand+reset+2 +verilator+coverage+file+"$data/coverage.dat"
