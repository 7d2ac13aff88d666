#!/usr/bin/env bash
# Acquisition unit test; pass +quick to leave out the 64-bin cold search
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
build=${TEST_BUILD:-$root/build/acq}
mkdir -p "$build"
cd "$root/dv/unit/acq"

make BUILD="$build" "$build/Vtb_acq_top" >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  exit 1
}
"$build/Vtb_acq_top" "$@"
