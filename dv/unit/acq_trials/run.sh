#!/usr/bin/env bash
# Acquisition trials; without arguments the short version: 2 trials over 8 bins
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${TEST_BUILD:-$root/build/acq_trials}
mkdir -p "$build"
make -s -C "$root/dv/unit/acq_trials" ROOT="$root" BUILD="$build" build >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}
if [[ $# -eq 0 ]]; then
  set -- +trials=2 +bins=8
fi
exec "$build/Vtb_acq_trials_top" "$@"
