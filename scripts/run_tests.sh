#!/usr/bin/env bash
# Run every test directory named in the list, in parallel, and print the closing tally
#
# A list line is a test directory, optionally followed by "known <reason>". A known test
# still runs and its result is printed, but its failure does not fail the run.
set -uo pipefail

list=$1
out=$2
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$out"

tests=()
reasons=()
while read -r test mark reason; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  tests+=("$test")
  if [[ "${mark:-}" == known ]]; then
    reasons+=("${reason:-no reason given}")
  else
    reasons+=("")
  fi
done <"$list"

# Build the shared top-level testbench once, so parallel runs do not queue on its lock
if [[ -x dv/tb/build.sh ]]; then
  echo "building the top-level testbench"
  dv/tb/build.sh "$PWD/build/tb/top" >"$out/tb_build.log" 2>&1 || {
    tail -n 30 "$out/tb_build.log"
    echo "0 passed, 1 failed"
    exit 1
  }
fi

run_one() {
  local test=$1 out=$2
  local name=${test//\//_}
  local log="$out/$name.log" start=$SECONDS
  if [[ ! -x "$test/run.sh" ]]; then
    echo "no executable run.sh" >"$log"
    echo "FAIL 0" >"$out/$name.result"
    return
  fi
  if TEST_BUILD="$PWD/$out/$name" timeout "${TEST_TIMEOUT:-1500}" "$test/run.sh" >"$log" 2>&1; then
    echo "PASS $((SECONDS - start))" >"$out/$name.result"
  else
    echo "FAIL $((SECONDS - start))" >"$out/$name.result"
  fi
}
export -f run_one

rm -f "$out"/*.result
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out"

passed=0
failed=0
known=0
for index in "${!tests[@]}"; do
  test=${tests[$index]}
  reason=${reasons[$index]}
  name=${test//\//_}
  read -r verdict seconds <"$out/$name.result" 2>/dev/null || verdict=FAIL
  if [[ "$verdict" == PASS ]]; then
    passed=$((passed + 1))
    if [[ -n "$reason" ]]; then
      echo "PASS $test (${seconds} s), listed as a known issue: remove it from the list"
    else
      echo "PASS $test (${seconds} s)"
    fi
  elif [[ -n "$reason" ]]; then
    known=$((known + 1))
    echo "KNOWN FAIL $test (${seconds:-?} s): $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $test (${seconds:-?} s), log in $out/$name.log"
    tail -n 15 "$out/$name.log" | sed 's/^/  /'
  fi
done

if [[ $known -gt 0 ]]; then
  echo "$known known-issue tests failed and are not counted below"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
