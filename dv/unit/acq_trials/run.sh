#!/usr/bin/env bash
# Acquisition trials. Without arguments the short version runs: two trials over 8 bins, then the
# full-scale snapshot at 1 ms x 20 and 20 ms x 1.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${TEST_BUILD:-$root/build/acq_trials}
mkdir -p "$build"
make -s -C "$root/dv/unit/acq_trials" ROOT="$root" BUILD="$build" build >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}
if [[ $# -gt 0 ]]; then
  exec "$build/Vtb_acq_trials_top" "$@"
fi

passed=0
failed=0
for args in "+trials=2 +bins=8" "+full_scale +trials=2 +bins=2"; do
  # shellcheck disable=SC2086
  "$build/Vtb_acq_trials_top" $args | tee "$build/run.log" || true
  tally=$(tail -n 1 "$build/run.log")
  if [[ "$tally" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
