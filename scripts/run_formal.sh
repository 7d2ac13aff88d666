#!/usr/bin/env bash
# Run every SymbiYosys job under formal/ and fail unless each one passes
set -uo pipefail

out=$(realpath -m "$1")
passed=0
failed=0
mkdir -p "$out"

mapfile -t jobs < <(find formal -name '*.sby' | sort)
for job in "${jobs[@]}"; do
  name=$(basename "$job" .sby)
  dir="$out/$(basename "$(dirname "$job")")_$name"
  if (cd "$(dirname "$job")" && sby -f --prefix "$dir" "$(basename "$job")" >"$dir.log" 2>&1) &&
    grep -q "DONE (PASS" "$dir.log" && ! grep -q -E "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "$dir.log"; then
    echo "PASS $job"
    passed=$((passed + 1))
  else
    echo "FAIL $job, log in $dir.log"
    grep -E "summary|ERROR" "$dir.log" | tail -n 6 | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
