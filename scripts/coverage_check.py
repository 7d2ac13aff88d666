#!/usr/bin/env python3
"""Count line, branch and cover-point coverage from verilator_coverage output and check the targets."""

import argparse
import collections
import os
import re
import sys

DECISIONS = ("case", "if", "else", "elsif")


def fail(message):
    sys.exit(f"coverage: {message}")


def read_sources(file_list):
    sources = []
    for line in open(file_list):
        line = line.strip()
        if line.endswith(".sv"):
            if not os.path.exists(line):
                fail(f"{file_list} names {line}, which does not exist")
            sources.append(line)
    if not sources:
        fail(f"no sources in {file_list}")
    return sources


# An exclusion is a function name, a cover point (cover:<name>), or <file>:/<text>/ with an
# optional +<lines>, which excludes the one line holding the text and the lines after it.
# Text anchors follow the code when lines move, and every entry must match, so stale ones fail.
def read_exclusions(path, sources):
    lines = collections.defaultdict(set)
    covers = {}
    texts = {source: open(source, errors="replace").read().splitlines() for source in sources}
    for raw in open(path):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = re.match(r"^(\S+)\s+(\S.*)$", raw.strip())
        if not match:
            fail(f"exclusion without a reason: {raw.strip()}")
        where = match.group(1)
        if where.startswith("cover:"):
            covers[where[len("cover:"):]] = match.group(2)
            continue
        anchor = re.match(r"^([^:\s]+):/(.*?)/(?:\+(\d+))?\s", raw.strip() + " ")
        if anchor:
            source, text, extra = anchor.group(1), anchor.group(2), int(anchor.group(3) or 0)
            if source not in texts:
                fail(f"exclusion names a file outside the build: {raw.strip()}")
            hits = [number for number, line in enumerate(texts[source], 1) if text in line]
            if len(hits) != 1:
                fail(f"exclusion anchor matches {len(hits)} lines, not one: {raw.strip()}")
            lines[source].update(range(hits[0], hits[0] + extra + 1))
            continue
        found = False
        for source, text in texts.items():
            for index, line in enumerate(text):
                if re.search(rf"\bfunction\b.*\b{re.escape(where)}\s*\(", line):
                    last = next((end for end in range(index, len(text)) if "endfunction" in text[end]), None)
                    if last is None:
                        fail(f"no endfunction for {where} in {source}")
                    lines[source].update(range(index + 1, last + 2))
                    found = True
        if not found:
            fail(f"exclusion matches nothing: {raw.strip()}")
    return lines, covers


# Cover points are listed in the test plan's table under the heading "Cover points"
def read_plan_covers(plan):
    text = open(plan).read().splitlines()
    try:
        start = text.index("Cover points")
    except ValueError:
        fail(f"{plan} has no Cover points section")
    names = []
    body = text[start + 2:]
    for index, line in enumerate(body):
        if line.strip() and index + 1 < len(body) and re.match(r"^[-=~^]{3,}$", body[index + 1]):
            break
        match = re.match(r"^\s+\* - ``(\w+)``", line)
        if match:
            names.append(match.group(1))
    if not names:
        fail(f"the Cover points section of {plan} lists no cover point")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--annotated", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--sources", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--target", type=float, required=True)
    args = parser.parse_args()

    sources = read_sources(args.sources)
    if not os.path.exists(args.exclusions):
        fail(f"no exclusion file {args.exclusions}")
    excluded, excluded_covers = read_exclusions(args.exclusions, sources)
    plan_covers = read_plan_covers(args.plan)

    # Points of the merged data
    # Branch arms and cover points count once per source location, because the annotation
    # repeats a point on every line of its span.
    arms = {}
    covers = {}
    files_with_points = set()
    if not os.path.exists(args.data):
        fail(f"no merged data {args.data}")
    for line in open(args.data, errors="replace"):
        if line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            fail(f"cannot parse {args.data}: {line[:60]}")
        keys = dict(re.findall("\x01([^\x01\x02]+)\x02([^\x01]*)", match.group(1)))
        if "f" not in keys or "l" not in keys or "t" not in keys:
            fail(f"point without file, line or type in {args.data}: {line[:60]}")
        path, number, hit = keys["f"], int(keys["l"]), int(match.group(2)) > 0
        files_with_points.add(path)
        if keys["t"] == "user":
            name = keys.get("o", "")
            if not re.match(r"^\w+$", name):
                fail(f"cover point without a name in {args.data}: {line[:60]}")
            covers[name] = covers.get(name, False) or hit
            continue
        if path not in sources:
            fail(f"point in a file outside {args.sources}: {path}")
        if number in excluded[path]:
            continue
        location = (path, number, keys.get("n"), keys.get("o"))
        if keys["t"] == "branch" or keys["t"] == "line" and keys.get("o") in DECISIONS:
            arms[location] = arms.get(location, False) or hit
        elif keys["t"] not in ("line", "branch", "expr", "toggle"):
            fail(f"point of unknown type {keys['t']} in {args.data}")

    # Lines from the annotation
    # A source line is covered when every line point listed under it was hit.
    source_re = re.compile(r"^[ %~]\d{6,} ")
    point_re = re.compile(r"^([+-])\d{6,}  point: type=(\w+) ")
    totals = {}
    regions = []
    for path in sources:
        name = os.path.join(args.annotated, path)
        if not os.path.exists(name):
            name = os.path.join(args.annotated, os.path.basename(path))
        file_arms = [hit for location, hit in arms.items() if location[0] == path]
        if not os.path.exists(name):
            if path in files_with_points:
                fail(f"{path} has points but no annotation")
            totals[path] = [0, 0, 0, 0]
            continue
        original = open(path, errors="replace").read().splitlines()
        annotation = open(name, errors="replace").read().splitlines()
        if annotation[:1] != ["//      // verilator_coverage annotation"]:
            fail(f"no annotation header in {name}")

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
                fail(f"cannot parse {name}:{number}: {text[:60]}")
            body = text[prefix.end():] if prefix else text[8:]
            if number > len(original) or body.rstrip() != original[number - 1].rstrip():
                fail(f"{name}:{number} does not match {path}")
        if number != len(original):
            fail(f"{name} has {number} source lines, {path} has {len(original)}")
        totals[path] = [lines_hit, lines_all, sum(file_arms), len(file_arms)]

    # Tables
    def percent(hit, total):
        return f"{100.0 * hit / total:6.1f}" if total else "     -"

    def row(label, counts):
        lines_hit, lines_all, arms_hit, arms_all = counts
        return (f"{label:38} {percent(lines_hit, lines_all)} {lines_hit:5}/{lines_all:<5}"
                f" {percent(arms_hit, arms_all)} {arms_hit:5}/{arms_all:<5}")

    units = collections.OrderedDict()
    for path in sources:
        unit = path.split("/")[1] if path.count("/") > 1 else "top"
        units[unit] = [a + b for a, b in zip(units.get(unit, [0, 0, 0, 0]), totals[path])]
    total = [sum(column) for column in zip(*totals.values())]
    if not total[1] or not total[3]:
        fail("no line or branch points found")

    header = f"{'line %':>6} {'lines':>11} {'branch':>6} {'arms':>11}"
    print(f"{'file':38} {header}")
    for path in sources:
        if totals[path][1] or totals[path][3]:
            print(row(path, totals[path]))
    print(f"\n{'unit':38} {header}")
    for unit, counts in units.items():
        if counts[1] or counts[3]:
            print(row(unit, counts))
    print(row("total", total))

    print("\nlargest uncovered regions (lines):")
    for path, first, last, count, text in sorted(regions, key=lambda region: -region[3])[:15]:
        print(f"  {count:3}  {path}:{first}-{last}  {text[:50]}")

    # Cover points
    # Every cover point of the RTL is listed in the test plan, and every one is hit or excluded.
    problems = []
    print("\ncover points:")
    for name in sorted(covers):
        if covers[name]:
            state = "hit"
        elif name in excluded_covers:
            state = f"not hit, excluded: {excluded_covers[name]}"
        else:
            state = "not hit"
            problems.append(f"cover point {name} is not hit and not excluded")
        print(f"  {name}: {state}")
        if name not in plan_covers:
            problems.append(f"cover point {name} is not listed in {args.plan}")
    for name in plan_covers:
        if name not in covers:
            problems.append(f"{args.plan} lists cover point {name}, which has no data")
    for name in excluded_covers:
        if name not in covers:
            problems.append(f"exclusion names cover point {name}, which has no data")
        elif covers[name]:
            problems.append(f"cover point {name} is hit: remove its exclusion")

    line_rate = 100.0 * total[0] / total[1]
    branch_rate = 100.0 * total[2] / total[3]
    print(f"\nline {line_rate:.1f}%, branch {branch_rate:.1f}%, target {args.target:g}% each")
    if line_rate < args.target:
        problems.append(f"line coverage {line_rate:.1f}% is below {args.target:g}%")
    if branch_rate < args.target:
        problems.append(f"branch coverage {branch_rate:.1f}% is below {args.target:g}%")
    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        sys.exit(1)
    print("coverage: targets met")


if __name__ == "__main__":
    main()
