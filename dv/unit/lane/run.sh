#!/usr/bin/env bash
# Correlator lane unit test
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/lane}
mkdir -p "$build"
cd "$root/dv/unit/lane"

make BUILD="$build" "$build/Vtb_lane_top" >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  exit 1
}
"$build/Vtb_lane_top"
