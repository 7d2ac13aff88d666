#!/usr/bin/env bash
# Line and branch coverage of the RTL from the top-level tests: coverage.sh [build-dir]
set -uo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
cd "$repo"
out=$(mkdir -p "${1:-build/cov}" && cd "${1:-build/cov}" && pwd)
target=90
start=$SECONDS
rm -rf "$out/run" "$out/annotated" "$out/merged.dat"
mkdir -p "$out/run"

# Coverage dump hook
# The testbench main never writes coverage, so a bound module writes it from its final block,
# which the testbench runs when it deletes the model, pass or fail.
cat >"$out/msl_cov_dump.sv" <<'EOF'
module msl_cov_dump;
  final $c("Verilated::threadContextp()->coveragep()->write();");
endmodule
bind msl_top msl_cov_dump u_cov_dump ();
EOF

# Instrumented testbench
# build.sh takes no extra Verilator options, so we shadow verilator with an exported function.
export coverage_hook="$out/msl_cov_dump.sv"
verilator() { command verilator --coverage-line --coverage-user "$@" "$coverage_hook"; }
export -f verilator
echo "coverage: building the testbench in $out/tb"
dv/tb/build.sh "$out/tb" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  exit 1
}
unset -f verilator

# Top-level tests in parallel
# The plusargs are those of dv/tests/run_top.sh. We run the binary directly so that an edit
# elsewhere in the tree during the run cannot trigger a rebuild halfway through.
mapfile -t tests < <(awk '$1 ~ /^dv\/tests\// { print $1, ($2 == "known") }' dv/tests.list)
run_one() {
  local name=${1##*/} known=$2
  local dir="$out/run/$name"
  mkdir -p "$dir"
  cd "$dir" || return
  timeout "${TEST_TIMEOUT:-1500}" "$out/tb/msl_tb" +test="$name" +seed=1 +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/coverage.dat" >"$dir/test.log" 2>&1
  echo "$? $known" >"$dir/status"
}
export -f run_one
export out
echo "coverage: running ${#tests[@]} tests"
printf '%s\n' "${tests[@]}" | xargs -P "$(nproc)" -n 2 bash -c 'run_one "$@"' _

# Every test must pass and leave its own coverage file
failed=0
dats=()
for line in "${tests[@]}"; do
  name=${line%% *}
  name=${name##*/}
  dir="$out/run/$name"
  read -r code known <"$dir/status" 2>/dev/null || code=missing
  if [[ ! -s "$dir/coverage.dat" ]]; then
    echo "FAIL $name: no coverage.dat (exit $code), log in $dir/test.log"
    failed=1
  elif [[ "$code" != 0 && "$known" != 1 ]]; then
    echo "FAIL $name: exit $code, log in $dir/test.log"
    tail -5 "$dir/test.log" | sed 's/^/  /'
    failed=1
  else
    dats+=("$dir/coverage.dat")
  fi
done
[[ ${#tests[@]} -gt 0 && $failed -eq 0 ]] || exit 1

# Merge and annotate
verilator_coverage --write "$out/merged.dat" "${dats[@]}" >"$out/merge.log" 2>&1 &&
  verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-points --annotate-min 1 \
    "$out/merged.dat" >"$out/annotate.log" 2>&1 || {
  cat "$out/merge.log" "$out/annotate.log"
  exit 1
}

python3 - "$out/annotated" "$out/merged.dat" rtl/msl_top.f lint/coverage_exclusions "$target" <<'EOF' || exit 1
import collections
import os
import re
import sys

annotated, merged, file_list, exclusion_file, target = sys.argv[1:]
sources = [line.strip() for line in open(file_list) if line.strip().endswith(".sv")]
decisions = ("case", "if", "else", "elsif")

# Exclusions name a function, excluded in every file that defines it, or <file>:<first>-<last>
excluded = collections.defaultdict(set)
if os.path.exists(exclusion_file):
    for line in open(exclusion_file):
        if not line.strip() or line.startswith("#"):
            continue
        where = line.split()[0]
        if len(line.split()) < 2:
            sys.exit(f"coverage: exclusion without a reason: {line.strip()}")
        match = re.match(r"^(\S+):(\d+)-(\d+)$", where)
        if match and match.group(1) in sources:
            excluded[match.group(1)].update(range(int(match.group(2)), int(match.group(3)) + 1))
            continue
        found = False
        for path in sources:
            text = open(path, errors="replace").read().splitlines()
            for index, source_line in enumerate(text):
                if re.search(rf"\bfunction\b.*\b{re.escape(where)}\s*\(", source_line):
                    last = next(end for end in range(index, len(text)) if "endfunction" in text[end])
                    excluded[path].update(range(index + 1, last + 2))
                    found = True
        if not found:
            sys.exit(f"coverage: exclusion matches nothing: {line.strip()}")

# Branch arms and cover points are counted from the merged data, once per source location,
# because the annotation repeats a point on every line of its span
arms = {}
covers = {}
files_with_points = set()
for line in open(merged, errors="replace"):
    if line.startswith("#"):
        continue
    match = re.match(r"^C '(.*)' (\d+)$", line)
    if not match:
        sys.exit(f"coverage: cannot parse {merged}: {line[:60]}")
    keys = dict(re.findall("\x01([^\x01\x02]+)\x02([^\x01]*)", match.group(1)))
    path, number, hit = keys.get("f"), int(keys.get("l", 0)), int(match.group(2)) > 0
    files_with_points.add(path)
    if path not in sources or number in excluded[path]:
        continue
    location = (path, number, keys.get("n"), keys.get("o"))
    if keys.get("t") == "branch" or keys.get("t") == "line" and keys.get("o") in decisions:
        arms[location] = arms.get(location, False) or hit
    elif keys.get("t") == "user":
        covers[location] = covers.get(location, False) or hit

# A source line is covered when every line point listed under it was hit
source_re = re.compile(r"^[ %~]\d{6,} ")
point_re = re.compile(r"^([+-])\d{6,}  point: type=(\w+) ")
totals = {}
regions = []
for path in sources:
    name = os.path.join(annotated, os.path.basename(path))
    file_arms = [hit for location, hit in arms.items() if location[0] == path]
    if not os.path.exists(name):
        if path in files_with_points:
            sys.exit(f"coverage: {path} has points but no annotation")
        totals[path] = [0, 0, 0, 0]
        continue
    original = open(path, errors="replace").read().splitlines()
    annotation = open(name, errors="replace").read().splitlines()
    if annotation[:1] != ["//      // verilator_coverage annotation"]:
        sys.exit(f"coverage: no annotation header in {name}")

    lines_hit = lines_all = 0
    number = 0
    state = None
    last_miss = -10
    for text in annotation[1:] + ["<end>"]:
        point = point_re.match(text)
        if point:
            if point.group(2) == "line" and number not in excluded[path]:
                state = state is not False and point.group(1) == "+"
            continue

        # Close the previous source line and grow its uncovered region
        if state is not None:
            lines_all += 1
            lines_hit += state
            if not state:
                if number - last_miss <= 3:
                    regions[-1][2] = number
                    regions[-1][3] += 1
                else:
                    regions.append([path, number, number, 1, original[number - 1].strip()])
                last_miss = number
            state = None

        # The annotation ends with one blank line past the source
        if text == "<end>" or number == len(original) and text.strip() == "":
            break
        number += 1
        prefix = source_re.match(text)
        if not (prefix or text.startswith("        ") or text.strip() == ""):
            sys.exit(f"coverage: cannot parse {name}:{number}: {text[:60]}")
        body = text[prefix.end():] if prefix else text[8:]
        if number > len(original) or body.rstrip() != original[number - 1].rstrip():
            sys.exit(f"coverage: {name}:{number} does not match {path}")
    if number != len(original):
        sys.exit(f"coverage: {name} has {number} source lines, {path} has {len(original)}")
    totals[path] = [lines_hit, lines_all, sum(file_arms), len(file_arms)]

# Tables
def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"

def row(label, counts):
    lines_hit, lines_all, arms_hit, arms_all = counts
    return (f"{label:34} {percent(lines_hit, lines_all)} {lines_hit:5}/{lines_all:<5}"
            f" {percent(arms_hit, arms_all)} {arms_hit:5}/{arms_all:<5}")

units = {unit: [0, 0, 0, 0] for unit in ("common", "fe", "ring", "sched", "lane", "loop", "meas", "host", "top")}
for path in sources:
    unit = path.split("/")[1] if path.count("/") > 1 else "top"
    units[unit] = [a + b for a, b in zip(units[unit], totals[path])]
total = [sum(column) for column in zip(*totals.values())]
if not total[1] or not total[3]:
    sys.exit("coverage: no line or branch points found")

header = f"{'line %':>6} {'lines':>11} {'branch':>6} {'arms':>11}"
print(f"{'file':34} {header}")
for path in sources:
    if totals[path][1] or totals[path][3]:
        print(row(path, totals[path]))
print(f"\n{'unit':34} {header}")
for unit, counts in units.items():
    if counts[1] or counts[3]:
        print(row(unit, counts))
print(row("total", total))
print(f"cover points hit: {sum(covers.values())}/{len(covers)}")

print("\nlargest uncovered regions (lines):")
for path, first, last, count, text in sorted(regions, key=lambda region: -region[3])[:10]:
    print(f"  {count:3}  {path}:{first}-{last}  {text[:50]}")

line_rate = 100.0 * total[0] / total[1]
branch_rate = 100.0 * total[2] / total[3]
met = "met" if min(line_rate, branch_rate) >= float(target) else "not met"
print(f"\ntarget {target}% line and branch: {met}")
EOF
echo "coverage: $((SECONDS - start)) s, annotated sources in $out/annotated"
