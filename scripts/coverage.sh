#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL from the top-level tests: coverage.sh [tests-dir]
set -uo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
cd "$repo"
tests_out=${1:-build/tests}
out=build/cov
binary=build/tb/top/msl_tb
start=$SECONDS
mkdir -p "$out" "$tests_out"
rm -rf "$out/annotated" "$out/merged.dat"

mapfile -t tests < <(awk '$1 ~ /^dv\/tests\// { print $1 }' dv/tests.list)
if [[ ${#tests[@]} -eq 0 ]]; then
  echo "coverage: no top-level tests in dv/tests.list"
  exit 1
fi

# Data left by make test
# A test's file counts when it is newer than the testbench and the testbench is newer than every
# source. Otherwise we run the top-level tests here, which also rebuilds the testbench.
stale=""
if [[ ! -x "$binary" ]] || ! grep -q '^VM_COVERAGE = 1' build/tb/top/Vmsl_top_classes.mk 2>/dev/null; then
  stale="no instrumented testbench"
elif [[ -n "$(find rtl dv/tb dv/tests dv/model dv/synth include -newer "$binary" \
      \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.h' \) -print -quit)" ]]; then
  stale="sources newer than the testbench"
else
  for test in "${tests[@]}"; do
    name=${test//\//_}
    if [[ ! "$tests_out/$name/coverage.dat" -nt "$binary" || ! -s "$tests_out/$name.result" ]]; then
      stale="no current data from $test"
      break
    fi
  done
fi
if [[ -n "$stale" ]]; then
  echo "coverage: $stale, running the top-level tests"
  grep -E '^dv/tests/' dv/tests.list >"$out/tests.list"
  scripts/run_tests.sh "$out/tests.list" "$tests_out" >"$out/tests.log" 2>&1
  tail -n 1 "$out/tests.log"
fi

# Every listed test passed (or is known to fail) and left its file
failed=0
dats=()
for test in "${tests[@]}"; do
  name=${test//\//_}
  read -r verdict _ <"$tests_out/$name.result" 2>/dev/null || verdict=missing
  known=$(awk -v test="$test" '$1 == test && $2 == "known"' dv/tests.list)
  if [[ ! -s "$tests_out/$name/coverage.dat" ]]; then
    echo "FAIL $test: no coverage file ($verdict), log in $tests_out/$name.log"
    failed=1
  elif [[ "$verdict" != PASS && -z "$known" ]]; then
    echo "FAIL $test: $verdict, log in $tests_out/$name.log"
    failed=1
  else
    dats+=("$tests_out/$name/coverage.dat")
  fi
done
[[ $failed -eq 0 ]] || exit 1

# Merge and annotate
if ! verilator_coverage --write "$out/merged.dat" "${dats[@]}" >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-points --annotate-min 1 \
    "$out/merged.dat" >"$out/annotate.log" 2>&1; then
  cat "$out/merge.log" "$out/annotate.log"
  exit 1
fi

python3 scripts/coverage_check.py --annotated "$out/annotated" --data "$out/merged.dat" \
  --sources rtl/msl_top.f --exclusions lint/coverage_exclusions --plan doc/test_plan.rst --target 90 ||
  exit 1
echo "coverage: ${#dats[@]} tests merged in $((SECONDS - start)) s, annotated sources in $out/annotated"
