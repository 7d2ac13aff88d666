#!/usr/bin/env bash
# Run every test directory named in the list and print the closing tally
set -uo pipefail

list=$1
out=$2
passed=0
failed=0
mkdir -p "$out"

while read -r test _; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  name=${test//\//_}
  log="$out/$name.log"
  if [[ ! -x "$test/run.sh" ]]; then
    echo "FAIL $test (no executable run.sh)"
    failed=$((failed + 1))
    continue
  fi
  start=$SECONDS
  if TEST_BUILD="$PWD/$out/$name" "$test/run.sh" >"$log" 2>&1; then
    echo "PASS $test ($((SECONDS - start)) s)"
    passed=$((passed + 1))
  else
    echo "FAIL $test ($((SECONDS - start)) s), log in $log"
    tail -n 15 "$log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done <"$list"

echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
