#!/usr/bin/env bash
# Run the SymbiYosys jobs under formal/ and fail unless each one passes
#   run_formal.sh OUT         default tasks of every job, two jobs at a time
#   run_formal.sh OUT long    the tasks left out of the default set
set -uo pipefail

out=$(realpath -m "$1")
set_name=${2:-default}
mkdir -p "$out"

# One job, or one task of a job. Prints a single PASS or FAIL line.
run_job() {
  local job=$1 task=${2:-}
  local dir log start
  # sby adds the task to the folder name itself
  dir="$out/$(basename "$(dirname "$job")")_$(basename "$job" .sby)"
  log="$dir${task:+_$task}.log"
  start=$SECONDS
  if (cd "$(dirname "$job")" && sby -f --prefix "$dir" "$(basename "$job")" $task >"$log" 2>&1) &&
    grep -q "DONE (PASS" "$log" && ! grep -q -E "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "$log"; then
    echo "PASS $job${task:+ $task} ($((SECONDS - start)) s)"
  else
    echo "FAIL $job${task:+ $task} ($((SECONDS - start)) s), log in $log"
    grep -E "summary|ERROR" "$log" | tail -n 6 | sed 's/^/  /'
  fi
}
export -f run_job
export out

mapfile -t jobs < <(find formal -name '*.sby' | sort)
runs=()
for job in "${jobs[@]}"; do
  if [[ $set_name == long ]]; then
    # Tasks that sby lists but does not run by default
    mapfile -t all < <(cd "$(dirname "$job")" && sby --dumptasks "$(basename "$job")")
    mapfile -t defaults < <(cd "$(dirname "$job")" && sby --dumpdefaults "$(basename "$job")")
    for task in "${all[@]}"; do
      [[ " ${defaults[*]} " == *" $task "* ]] || runs+=("$job $task")
    done
  else
    runs+=("$job")
  fi
done

if [[ ${#runs[@]} -eq 0 ]]; then
  echo "no formal jobs in the $set_name set"
  echo "0 passed, 1 failed"
  exit 1
fi

results=$(printf '%s\n' "${runs[@]}" | xargs -P 2 -L 1 bash -c 'run_job "$@"' _)
echo "$results"
passed=$(grep -c '^PASS' <<<"$results")
failed=$(( ${#runs[@]} - passed ))
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
