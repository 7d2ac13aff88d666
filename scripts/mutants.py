#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in mutants/table.tsv."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
SHUF_SEED = "mesolite-mutants"


@dataclass
class Unit:
    files: list
    test: str
    control: int
    data: int
    env: dict = field(default_factory=dict)


# Shares of the 30 mutants. A unit without files is not built yet, so it draws nothing.
# Its file globs and test are filled in when it lands, and the next draw appends its rows.
UNITS = {
    "lane": Unit(["rtl/lane/*.sv"], "dv/unit/lane", 3, 3),
    "sched": Unit(["rtl/sched/*.sv"], "dv/unit/sched", 2, 2),
    "fe": Unit(["rtl/fe/*.sv", "rtl/ring/*.sv"], "dv/unit/ring", 2, 2),
    "loop": Unit(["rtl/loop/*.sv"], "dv/unit/loop", 2, 1, {"LOOP_BENCHES": "msl_loop_engine"}),
    "meas": Unit(["rtl/meas/*.sv"], "dv/unit/loop", 1, 1, {"LOOP_BENCHES": "msl_meas"}),
    "host": Unit(
        [
            "rtl/host/msl_host.sv",
            "rtl/host/msl_host_front.sv",
            "rtl/host/msl_host_decode.sv",
            "rtl/host/msl_host_chan.sv",
            "rtl/host/msl_host_regs.sv",
        ],
        "dv/unit/host",
        1,
        2,
    ),
    "dma": Unit(["rtl/host/msl_dma_writer.sv"], "dv/unit/host", 1, 1),
    "fifo": Unit(["rtl/common/msl_async_fifo.sv"], "dv/unit/fifo", 1, 0),
    "acq": Unit(["rtl/acq/*.sv"], "dv/unit/acq", 1, 2),
    "dext": Unit(["rtl/data/*.sv"], "dv/unit/data", 1, 0),
    "power": Unit(["rtl/pwr/*.sv"], "dv/unit/pwr", 0, 1),
}

CONTROL_WORDS = (
    "state", "valid", "ready", "req", "ack", "grant", "gnt", "busy", "start", "stop", "done",
    "full", "empty", "pending", "push", "pop", "ptr", "pointer", "count", "cnt", "enable",
    "fire", "flush", "clear", "idle", "take", "accept", "flight", "settle", "wait", "active",
    "irq", "stall", "credit", "head", "tail", "level", "last", "first", "commit", "abort",
    "refuse",
)

SKIP_KEYWORDS = re.compile(
    r"^(module|endmodule|package|endpackage|import|export|input|output|inout|logic|wire|reg"
    r"|bit|byte|int|integer|shortint|longint|localparam|parameter|typedef|genvar|function"
    r"|endfunction|task|endtask|always_ff|always_comb|always_latch|always|initial|final"
    r"|generate|endgenerate|begin|end|endcase|else|for|foreach|while|case|casez|unique"
    r"|priority|struct|enum|union|assert|assume|cover|property|endproperty|sequence"
    r"|endsequence|default)\b|^[)}#]"
)
DECLARATION = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,|;|=(?!=))")
INSTANCE = re.compile(r"^\s*\w+\s*(#\s*\(|\w+\s*\()")
LABEL = re.compile(r"^[\w'.]+(\s*,\s*[\w'.]+)*\s*:(?!=)\s*")
LVALUE = re.compile(r"^(\{[^}]*\}|[\w.]+(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*)\s*(<=|=)(?!=)\s*")
SYSTEM_TASK = re.compile(r"\$(display|error|fatal|info|warning|finish|stop|write)")


def paren_depth(text):
    return text.count("(") - text.count(")")


def strip_comment(line):
    index = line.find("//")
    return line if index < 0 else line[:index]


def statement(line):
    """Returns (kind, region start, region end) for a logic line, or None."""
    code = strip_comment(line).rstrip()
    start = len(code) - len(code.lstrip())
    text = code[start:]
    if not text or re.search(r"rst_n", text) or "@(" in text or "`" in text or SYSTEM_TASK.search(text):
        return None

    # Leading end, else and case labels
    while True:
        match = re.match(r"^(end|else)\b\s*", text)
        if match and not re.match(r"^(end|else)\s*(begin)?\s*$", text):
            start += match.end()
            text = text[match.end():]
            continue
        match = LABEL.match(text)
        if match and not text.startswith("assign"):
            start += match.end()
            text = text[match.end():]
            continue
        break

    if not text or SKIP_KEYWORDS.match(text) or DECLARATION.match(text):
        return None

    # Region is the condition, the right-hand side or the whole continuation line
    if text.startswith("if ") or text.startswith("if("):
        open_at = start + text.index("(")
        depth = 0
        for index in range(open_at, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                return ("if", open_at + 1, index)
        return ("if", open_at + 1, len(code))

    end = len(code)
    while end > start and code[end - 1] in " ;":
        end -= 1
    if code[start:end].endswith("begin"):
        end -= len("begin")
    if text.startswith("assign "):
        equals = code.index("=", start)
        return ("assign", equals + 1, end)
    if text.startswith("return "):
        return ("return", start + len("return "), end)
    match = LVALUE.match(text)
    if match:
        return ("assign", start + match.end(), end)
    if re.match(r"^[\w!~(&|^?:+\-'{]", text):
        return ("cont", start, end)
    return None


def logic_lines(text):
    """Yields (line number, line, kind, region start, region end) for eligible lines."""
    skip_until_close = 0
    in_header = False
    in_typedef = False
    ifdef_stack = []
    reset_depth = 0
    for number, line in enumerate(text.split("\n"), 1):
        code = strip_comment(line).strip()

        # Reset branches only load reset values
        if reset_depth > 0:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            continue
        if re.match(r"^if\s*\(\s*!\s*\w*rst_n\w*\s*\)\s*begin", code):
            reset_depth = 1
            continue

        # Preprocessor blocks that synthesis does not see
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                hidden = (word == "ifndef" and name == "SYNTHESIS") or (
                    word == "ifdef" and name in ("FORMAL", "SIMULATION", "VERILATOR")
                )
                ifdef_stack.append(hidden)
            elif word == "else" and ifdef_stack:
                ifdef_stack[-1] = not ifdef_stack[-1]
            elif word == "endif" and ifdef_stack:
                ifdef_stack.pop()
            continue
        if any(ifdef_stack):
            continue

        # Module and function headers, instances, assertion macros
        if in_header:
            if re.match(r"^\)\s*;", code):
                in_header = False
            continue
        if skip_until_close > 0:
            skip_until_close += paren_depth(code)
            continue
        if in_typedef:
            if "}" in code and code.endswith(";"):
                in_typedef = False
            continue
        if re.match(r"^(module|function|task)\b", code) and not code.endswith(";"):
            in_header = paren_depth(code) > 0 or code.startswith("module")
            continue
        if code.startswith("typedef") and not code.endswith(";"):
            in_typedef = True
            continue
        if "`MSL_" in code or INSTANCE.match(code) and not LVALUE.match(code):
            depth = paren_depth(code)
            if depth > 0:
                skip_until_close = depth
            continue
        if code.startswith("."):
            continue

        found = statement(line)
        if found:
            yield (number, line) + found


# Fault operators, each returning the mutated line or None


def op_invert(line, kind, lo, hi):
    if kind == "if":
        return line[:lo] + "!(" + line[lo:hi] + ")" + line[hi:]
    match = re.compile(r"!(?!=)\s*(?=[\w(])").search(line, lo, hi)
    if match:
        return line[: match.start()] + line[match.end():]
    return None


def op_and_or(line, kind, lo, hi):
    match = re.compile(r"&&|\|\|").search(line, lo, hi)
    if not match:
        return None
    swap = "||" if match.group() == "&&" else "&&"
    return line[: match.start()] + swap + line[match.end():]


COMPARE = re.compile(r"==|!=|<=|>=|(?<![<>=!|\-])<(?![<=])|(?<![<>=!|\-])>(?![>=])")
COMPARE_SWAP = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}


def op_compare(line, kind, lo, hi):
    if "===" in line or "!==" in line:
        return None
    match = COMPARE.search(line, lo, hi)
    if not match:
        return None
    return line[: match.start()] + COMPARE_SWAP[match.group()] + line[match.end():]


CONSTANT = re.compile(
    r"(\d+)'([sS]?[bBdDhH])([0-9a-fA-F_]+)|'([01])(?![\w'])|(?<![\w'.])(\d+)(?![\w'.])"
)


def inside_brackets(line, position):
    return line.count("[", 0, position) > line.count("]", 0, position)


def op_constant(line, kind, lo, hi):
    for match in CONSTANT.finditer(line, lo, hi):
        if inside_brackets(line, match.start()):
            continue
        if match.group(1):
            width = int(match.group(1))
            base = {"b": 2, "d": 10, "h": 16}[match.group(2)[-1].lower()]
            value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
            text = format(value, {2: "b", 10: "d", 16: "x"}[base])
            new = f"{width}'{match.group(2)}{text}"
        elif match.group(4):
            new = "'1" if match.group(4) == "0" else "'0"
        else:
            new = str(int(match.group(5)) + 1)
        return line[: match.start()] + new + line[match.end():]
    return None


def op_bit_index(line, kind, lo, hi):
    match = re.compile(r"(?<=\w)\[(\d+)\]").search(line, lo, hi)
    if not match:
        return None
    index = int(match.group(1))
    swapped = index ^ 1
    return line[: match.start()] + f"[{swapped}]" + line[match.end():]


def op_stuck(line, kind, lo, hi):
    if kind != "assign" or not strip_comment(line).rstrip().endswith(";"):
        return None

    # Only a right-hand side that reads a signal, because a literal or an enum constant
    # stuck at 0 or 1 may well be the same value
    value = line[lo:hi].strip()
    if not re.search(r"\b[a-z]\w*_\w*|\b[a-z]+\b", re.sub(r"'[sS]?[bdhBDH]\w+", "", value)):
        return None
    digest = hashlib.sha256(line.encode()).digest()[0]
    stuck = "'1" if digest & 1 else "'0"
    return line[:lo].rstrip() + " " + stuck + line[hi:]


OPERAND = re.compile(r"\s*[!~]?\s*([\w.']+(\s*\[[^\]]*\])*)")


def operand_end(line, position, hi):
    """End of the operand that starts at position, or None."""
    index = position
    while index < hi and line[index] in " !~":
        index += 1
    if index < hi and line[index] == "(":
        depth = 0
        for scan in range(index, hi):
            depth += {"(": 1, ")": -1}.get(line[scan], 0)
            if depth == 0:
                return scan + 1
        return None
    match = OPERAND.match(line, index)
    if not match or match.end() == index:
        return None
    end = match.end()
    if end < hi and line[end] == "(":
        return operand_end(line, end, hi)
    return end


def op_drop_term(line, kind, lo, hi):
    for match in re.compile(r"&&|\|\||(?<=\s)[&|](?=\s)").finditer(line, lo, hi):
        end = operand_end(line, match.end(), hi)
        if end is None:
            continue
        before = match.start()
        leading = line[lo:before].strip() == ""
        if leading:
            while end < len(line) and line[end] == " ":
                end += 1
            return line[:before] + line[end:]
        while before > lo and line[before - 1] == " ":
            before -= 1
        return line[:before] + line[end:]
    return None


def op_plus_minus(line, kind, lo, hi):
    for index in range(lo, hi):
        char = line[index]
        if char not in "+-" or inside_brackets(line, index):
            continue
        after = line[index + 1] if index + 1 < len(line) else ""
        if after in "+-:=>":
            continue
        previous = line[lo:index].rstrip()
        if not previous or not re.search(r"[\w)\]']$", previous):
            continue
        return line[:index] + ("-" if char == "+" else "+") + line[index + 1:]
    return None


OPERATORS = {
    "invert": op_invert,
    "and_or": op_and_or,
    "compare": op_compare,
    "constant": op_constant,
    "bit_index": op_bit_index,
    "stuck": op_stuck,
    "drop_term": op_drop_term,
    "plus_minus": op_plus_minus,
}


def mutations(line, kind, lo, hi):
    result = []
    for name, operator in OPERATORS.items():
        new = operator(line, kind, lo, hi)
        if new is not None and new != line and "\t" not in new:
            result.append((name, new))
    return result


def classify(line, lo, hi):
    # Signals only, because width and type names such as EpochCountW say nothing
    for word in re.findall(r"\b[a-z]\w*", strip_comment(line)):
        for part in word.split("_"):
            if part == "en" or part.startswith(CONTROL_WORDS):
                return "control"
    return "data"


# Table


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    lines = path.read_text().split("\n")
    for text in lines[1:]:
        if not text:
            continue
        values = text.split("\t")
        values += [""] * (len(COLUMNS) - len(values))
        rows.append(dict(zip(COLUMNS, values)))
    return rows


def write_table(path, rows):
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(row[column] for column in COLUMNS) + "\n"
    path.write_text(text)


def live(row):
    return row["status"] not in ("no-build", "gone")


def committed_file(path):
    result = subprocess.run(
        ["git", "-C", str(ROOT), "show", f"HEAD:{path}"], capture_output=True, text=True
    )
    return result.stdout if result.returncode == 0 else None


def unit_files(unit):
    listing = subprocess.run(
        ["git", "-C", str(ROOT), "ls-tree", "-r", "--name-only", "HEAD", "rtl"],
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    pattern = [re.compile("^" + re.escape(glob).replace(r"\*", "[^/]*") + "$") for glob in unit.files]
    return sorted(path for path in listing if any(p.match(path) for p in pattern))


def draw(table_path):
    rows = read_table(table_path)
    taken = {(row["file"], row["old"]) for row in rows}

    # One candidate list across every built unit, in a fixed order before shuf
    candidates = {}
    for name, unit in UNITS.items():
        for path in unit_files(unit):
            text = committed_file(path)
            for number, line, kind, lo, hi in logic_lines(text):
                if (path, line) in taken or not mutations(line, kind, lo, hi):
                    continue
                candidates[f"{path}:{number}"] = (name, path, number, line, kind, lo, hi)

    seed = subprocess.Popen(["yes", SHUF_SEED], stdout=subprocess.PIPE)
    shuffled = subprocess.run(
        ["shuf", f"--random-source=/dev/fd/{seed.stdout.fileno()}"],
        input="\n".join(sorted(candidates)) + "\n",
        capture_output=True,
        text=True,
        pass_fds=(seed.stdout.fileno(),),
        check=True,
    ).stdout.split()
    seed.kill()
    seed.wait()

    # Fill each unit's control and data shares in shuffled order
    need = {}
    for name, unit in UNITS.items():
        for klass, target in (("control", unit.control), ("data", unit.data)):
            have = sum(1 for r in rows if r["unit"] == name and r["class"] == klass and live(r))
            need[(name, klass)] = target - have
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for key in shuffled:
        name, path, number, line, kind, lo, hi = candidates[key]
        klass = classify(line, lo, hi)
        if need.get((name, klass), 0) <= 0:
            continue
        # Least used operator so far, so the faults stay varied
        options = mutations(line, kind, lo, hi)
        used = [sum(1 for r in rows if r["operator"] == option_name) for option_name, _ in options]
        digest = int(hashlib.sha256(f"{path}:{line}".encode()).hexdigest(), 16)
        fewest = [option for option, count in zip(options, used) if count == min(used)]
        operator, new = fewest[digest % len(fewest)]
        row = {
            "id": f"M{next_id:02d}",
            "unit": name,
            "file": path,
            "line": str(number),
            "class": klass,
            "operator": operator,
            "old": line,
            "new": new,
            "test": UNITS[name].test,
            "status": "",
        }
        rows.append(row)
        added.append(row)
        need[(name, klass)] -= 1
        next_id += 1

    write_table(table_path, rows)
    for row in added:
        print(f"{row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} {row['operator']}")
    short = {key: count for key, count in need.items() if count > 0 and UNITS[key[0]].files}
    for (name, klass), count in sorted(short.items()):
        print(f"{name}: {count} {klass} rows short, no eligible line left")
    print(f"{len(added)} rows appended to {table_path}")


# Runs


def export_head(directory):
    if directory.exists():
        shutil.rmtree(directory)
    directory.mkdir(parents=True)
    archive = subprocess.Popen(["git", "-C", str(ROOT), "archive", "HEAD"], stdout=subprocess.PIPE)
    subprocess.run(["tar", "-x", "-C", str(directory)], stdin=archive.stdout, check=True)
    archive.wait()


def fresh_copy(pristine, directory):
    if directory.exists():
        shutil.rmtree(directory)
    directory.mkdir(parents=True)
    source = directory / "src"
    shutil.copytree(pristine, source, symlinks=True)
    # Own repository root, so run.sh scripts resolve paths inside the copy
    subprocess.run(["git", "init", "-q", str(source)], check=True)
    return source


def apply(source, row):
    path = source / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index] == row["old"]):
        matches = [i for i, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return index + 1


BUILD_ERROR = re.compile(r"Exiting due to|\.(cpp|h):\d+:\d+: error:|testbench build failed")
EVIDENCE = re.compile(r"%Error|%Fatal|ERROR|FAIL|[Mm]ismatch|[Ww]atchdog|Assertion|expected")


def run_test(source, test, env_extra, build, timeout):
    env = dict(os.environ)
    env.update(env_extra)
    env["TEST_BUILD"] = str(build / "test")
    env["MSL_TB_BUILD"] = str(build / "tb")
    (build / "test").mkdir(parents=True, exist_ok=True)
    log = build / "test.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        try:
            code = subprocess.run(
                [str(source / test / "run.sh")],
                cwd=source,
                env=env,
                stdout=handle,
                stderr=subprocess.STDOUT,
                timeout=timeout,
                start_new_session=True,
            ).returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.monotonic() - start, log


def module_name(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    return match.group(1) if match else None


def lint(source, row, log):
    top = module_name(source / row["file"])
    if top is None:
        return True
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Irtl/include", "-f", "rtl/msl_top.f",
         "--top-module", top],
        cwd=source,
        capture_output=True,
        text=True,
    )
    log.write_text(result.stdout + result.stderr)
    return result.returncode == 0


def evidence(log):
    for text in log.read_text(errors="replace").split("\n"):
        if EVIDENCE.search(text):
            return text.strip()[:110]
    return ""


def run_mutant(pristine, out, row, timeout):
    build = out / row["id"]
    source = fresh_copy(pristine, build)
    number = apply(source, row)
    if number is None:
        return "gone", 0.0, "line not found in the committed file"
    if not lint(source, row, build / "lint.log"):
        return "no-build", 0.0, evidence(build / "lint.log")
    unit = UNITS[row["unit"]]
    env = unit.env if row["test"] == unit.test else {}
    code, seconds, log = run_test(source, row["test"], env, build, timeout)
    if code is None:
        return "survived", seconds, f"wall-clock time-out after {timeout} s, no kill"
    if code == 0:
        return "survived", seconds, "test passed"
    text = log.read_text(errors="replace")
    if BUILD_ERROR.search(text):
        return "no-build", seconds, evidence(log)
    found = evidence(log)
    return "killed", seconds, found or f"exit {code} with no check message"


def run_baseline(pristine, out, test, env, timeout):
    name = "base_" + test.replace("/", "_") + "".join("_" + v for v in env.values())
    build = out / name
    source = fresh_copy(pristine, build)
    code, seconds, log = run_test(source, test, env, build, timeout)
    return code == 0, seconds, log


def run(table_path, out, only, jobs, timeout):
    rows = read_table(table_path)
    selected = [row for row in rows if live(row) and (not only or row["id"] in only)]
    if not selected:
        print("no rows to run")
        return 1
    out.mkdir(parents=True, exist_ok=True)
    pristine = out / "head"
    export_head(pristine)

    # Every catching test must pass unmutated, or its kills mean nothing
    baselines = {}
    for row in selected:
        unit = UNITS[row["unit"]]
        env = unit.env if row["test"] == unit.test else {}
        baselines[(row["test"], tuple(sorted(env.items())))] = None

    lock = threading.Lock()
    start = time.monotonic()
    results = {}

    def one_baseline(key):
        passed, seconds, log = run_baseline(pristine, out, key[0], dict(key[1]), timeout)
        with lock:
            state = "passes" if passed else f"FAILS, see {log}"
            print(f"baseline {key[0]} {' '.join('='.join(p) for p in key[1])} {state} ({seconds:.0f} s)",
                  flush=True)
        baselines[key] = passed

    def one_mutant(row):
        status, seconds, note = run_mutant(pristine, out, row, timeout)
        results[row["id"]] = (status, seconds, note)
        with lock:
            print(f"{row['id']} {row['unit']:5} {row['class']:7} {row['operator']:10} "
                  f"{row['file']}:{row['line']} {status} ({seconds:.0f} s) {note}", flush=True)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(one_baseline, key) for key in baselines]
        futures += [pool.submit(one_mutant, row) for row in selected]
        for future in futures:
            future.result()

    # Record statuses, keeping waivers as written
    killed = survived = waived = replaced = 0
    for row in selected:
        status, seconds, note = results[row["id"]]
        unit = UNITS[row["unit"]]
        env = unit.env if row["test"] == unit.test else {}
        if not baselines[(row["test"], tuple(sorted(env.items())))] and status == "killed":
            status = "survived"
            print(f"{row['id']} kill not counted because {row['test']} fails unmutated")
        if row["status"].startswith("waived:"):
            if status == "survived":
                waived += 1
                continue
        row["status"] = status
        if status == "killed":
            killed += 1
        elif status == "survived":
            survived += 1
        else:
            replaced += 1
    write_table(table_path, rows)

    if replaced:
        print(f"{replaced} rows left the table (no-build or gone): run {sys.argv[0]} --draw to append replacements")
    if waived:
        print(f"{waived} waived survivors")
    failed_baselines = sum(1 for passed in baselines.values() if not passed)
    print(f"runtime {time.monotonic() - start:.0f} s on {jobs} jobs")
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 and failed_baselines == 0 and replaced == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table", type=Path)
    parser.add_argument("out", type=Path, nargs="?", default=ROOT / "build" / "mutants")
    parser.add_argument("--draw", action="store_true", help="append rows up to every unit's share")
    parser.add_argument("--only", default="", help="comma-separated ids to run")
    # Two cores are left free on large machines, but a two-core machine still runs two mutants.
    # The cores are those this process may run on, so that taskset limits the jobs too, and the
    # wall-clock limit grows on a small machine, where each test gets a core to itself at most.
    cores = len(os.sched_getaffinity(0))
    parser.add_argument("--jobs", type=int, default=max(2, cores - 2))
    default_timeout = 600 * max(1, 8 // max(1, cores))
    parser.add_argument(
        "--timeout", type=int, default=int(os.environ.get("MUTANT_TIMEOUT", str(default_timeout)))
    )
    args = parser.parse_args()
    if args.draw:
        draw(args.table)
        return 0
    only = {item for item in args.only.split(",") if item}
    return run(args.table, args.out.resolve(), only, args.jobs, args.timeout)


if __name__ == "__main__":
    sys.exit(main())
