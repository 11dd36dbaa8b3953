#!/usr/bin/env python3
# ============================================================================
# mutants.py : Draw one-line RTL mutants and run them against their tests
# ============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutant_sby import PROOFS
from run_tests import available_cores, expected_seconds, read_list, read_results, read_times

COLUMNS = ["id", "file", "line", "old", "new", "operator", "unit", "test", "reason"]

TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py
# applies to a copy of the RTL in build/mutants/<id>/, never to the design
# itself, and runs against the test named in the test column. Rows are only
# added by later draws. A row leaves only if it does not build or its line is
# gone. Tabs in the text columns are written as \\t. The reason column holds
# "-", or for a row that no test can catch the proof that it is equivalent
# ("equivalent: ...") or the reason it is waived ("waived: ..."). At most two
# rows are waived. An equivalent row counts only when its miter in
# scripts/mutant_sby.py passes in the same run. Any other row that its test
# does not kill fails make mutants, until it gets a test that kills it or a
# miter proof, or is waived.
"""

MAX_WAIVED = 2

# ----------------------------------------------------------------------------
# Fault operators, a fixed list
# ----------------------------------------------------------------------------

OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&|])&(?![&=])", "|"),
    ("bitor-to-bitand", r"(?<![|&])\|(?![|=-])", "&"),
    ("plus-to-minus", r"(?<= )\+(?= )", "-"),
    ("minus-to-plus", r"(?<= )-(?= )", "+"),
    ("lt-to-le", r"(?<= )<(?= )", "<="),
    ("gt-to-ge", r"(?<= )>(?= )", ">="),
    ("ge-to-gt", r"(?<= )>=(?= )", ">"),
    ("not-dropped", r"!(?!=)", ""),
    ("invert-dropped", r"~(?![&|^])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"(?<![\w'])'0(?!\w)", "'1"),
    ("fill-one-to-zero", r"(?<![\w'])'1(?!\w)", "'0"),
    ("condition-true", "condition", "1'b1"),
    ("condition-false", "condition", "1'b0"),
]

# Lines that hold no mutable logic
SKIP_LINE = re.compile(
    r"^\s*(logic|bit|int|input|output|inout|parameter|localparam|module|endmodule|import|"
    r"typedef|function|endfunction|task|endtask|genvar|package|endpackage|for\s*\(genvar|"
    r"begin|end\b|endcase|default:|assert|assume|cover|a_\w+\s*:|\.|\)|`)")

# Names and operators that mark control logic; other lines count as datapath
CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|==|!=|&&|\|\||"
    r"\w*(valid|ready|state|enable|fire|grant|busy|full|empty|count|pointer|lock|pend|done|"
    r"request|ack|stall|hold|flag|select|load|retry|credit|error|match|hit|miss)\w*")


def condition_span(text):
    """Span of the condition inside the first 'if (...)' of a line."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def faults_of(text):
    """Every (operator, new line) that the fixed list gives for one line."""
    code = text.split("//", 1)[0]
    faults = []
    for name, pattern, replacement in OPERATORS:
        if pattern == "condition":
            span = condition_span(code)
            if span and code[span[0]:span[1]].strip() not in ("1'b1", "1'b0"):
                faults.append((name, text[:span[0]] + replacement + text[span[1]:]))
            continue
        for match in re.finditer(pattern, code):
            new = text[:match.start()] + replacement + text[match.end():]
            if new != text:
                faults.append((name, new))
    return faults


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda m: "\t" if m.group(1) == "t" else m.group(1), text)


def read_table(path):
    rows = []
    if not Path(path).exists():
        return rows
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#") or raw.startswith("id\t"):
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} columns")
        row = dict(zip(COLUMNS, fields))
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def append_rows(path, rows):
    exists = Path(path).exists() and Path(path).read_text().strip()
    with open(path, "a") as table:
        if not exists:
            table.write(TABLE_HEADER)
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join([row["id"], row["file"], str(row["line"]), escape(row["old"]),
                                   escape(row["new"]), row["operator"], row["unit"],
                                   row["test"], row["reason"]]) + "\n")


def unit_of(path):
    parts = Path(path).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else Path(path).stem


# ----------------------------------------------------------------------------
# draw
# ----------------------------------------------------------------------------


def shuf(items, count):
    """Pick count items with the shuf command, once."""
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("\n".join(str(index) for index in range(len(items))) + "\n")
    try:
        result = subprocess.run(["shuf", "-n", str(count), listing.name], check=True,
                                capture_output=True, text=True)
    finally:
        os.unlink(listing.name)
    return [items[int(word)] for word in result.stdout.split()]


def candidates(path):
    lines = Path(path).read_text().splitlines()
    found = []
    simulation_only = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if re.match(r"`if(n)?def\s+SYNTHESIS", stripped) or simulation_only:
            if stripped.startswith("`if"):
                simulation_only += 1
            elif stripped.startswith("`endif"):
                simulation_only -= 1
            continue
        code = text.split("//", 1)[0]
        if not code.strip() or SKIP_LINE.match(code):
            continue
        faults = faults_of(text)
        if faults:
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            found.append((path, number, text, kind, faults))
    return found


def changed_lines(path, since):
    """Line numbers added or changed in path since the revision, all for a new file."""
    known = subprocess.run(["git", "cat-file", "-e", f"{since}:{path}"], capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], check=True,
                          capture_output=True, text=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + length))
    return numbers


def draw(arguments):
    table = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in table}
    pool = []
    for path in arguments.files:
        if not Path(path).is_file():
            raise SystemExit(f"draw: {path} is missing")
        entries = [entry for entry in candidates(path) if (entry[0], entry[1]) not in taken]
        if arguments.since:
            numbers = changed_lines(path, arguments.since)
            if numbers is not None:
                entries = [entry for entry in entries if entry[1] in numbers]
        pool += entries
    control = [entry for entry in pool if entry[3] == "control"]
    data = [entry for entry in pool if entry[3] == "data"]
    want_control = (arguments.count + 1) // 2
    want_data = arguments.count - want_control
    if len(data) < want_data:
        print(f"draw: only {len(data)} datapath lines, the rest come from control logic")
        want_control += want_data - len(data)
        want_data = len(data)
    if len(control) < want_control:
        raise SystemExit(f"draw: only {len(control)} control lines for {want_control} mutants")
    drawn = shuf(control, want_control) + shuf(data, want_data)

    next_id = max([int(row["id"][1:]) for row in table] + [0]) + 1
    rows = []
    for path, number, text, kind, faults in drawn:
        operator, new = shuf(faults, 1)[0]
        rows.append({"id": f"M{next_id:03d}", "file": path, "line": number, "old": text,
                     "new": new, "operator": operator, "unit": unit_of(path), "test": "-",
                     "reason": "-"})
        print(f"M{next_id:03d} {kind:7} {path}:{number} {operator}")
        next_id += 1
    append_rows(arguments.table, rows)
    print(f"draw: {len(rows)} rows added to {arguments.table}")
    return 0


# ----------------------------------------------------------------------------
# renumber
# ----------------------------------------------------------------------------


def write_table(path, rows):
    Path(path).write_text("")
    append_rows(path, rows)


def line_map(path, since):
    """New line of every old line that the diff since the revision keeps.

    A line inside a changed hunk maps to the added line of the same text when
    the hunk holds exactly one, and is otherwise left out.
    """
    known = subprocess.run(["git", "cat-file", "-e", f"{since}:{path}"], capture_output=True)
    if known.returncode != 0:
        return None, []
    old_lines = subprocess.run(["git", "show", f"{since}:{path}"], check=True,
                               capture_output=True, text=True).stdout.split("\n")
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], check=True,
                          capture_output=True, text=True).stdout
    hunks = []
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@.*\n((?:[-+\\].*\n?)*)",
                             diff, re.MULTILINE):
        old_start, old_count = int(match.group(1)), int(match.group(2) or 1)
        new_start, new_count = int(match.group(3)), int(match.group(4) or 1)
        added = [text[1:] for text in match.group(5).splitlines() if text.startswith("+")]
        hunks.append((old_start, old_count, new_start, new_count, added))
    mapping = {}
    shift = 0
    position = 0
    for number in range(1, len(old_lines) + 1):
        while position < len(hunks) and hunks[position][1] == 0 and hunks[position][0] < number:
            shift += hunks[position][3]
            position += 1
        if position < len(hunks) and hunks[position][1] and hunks[position][0] <= number:
            old_start, old_count, new_start, new_count, added = hunks[position]
            same = [new_start + index for index, text in enumerate(added)
                    if text == old_lines[number - 1]]
            if len(same) == 1:
                mapping[number] = same[0]
            if number == old_start + old_count - 1:
                shift += new_count - old_count
                position += 1
            continue
        mapping[number] = number + shift
    return mapping, old_lines


def renumber(arguments):
    """Follow rows whose line moved; drop rows whose line is gone.

    With --since, a row whose text is at its line in that revision follows
    the line through the diff. Without it, or where the diff does not place
    the line, the nearest line of the same text is taken and listed.
    """
    rows = read_table(arguments.table)
    maps = {}
    kept = []
    for row in rows:
        target = Path(row["file"])
        lines = target.read_text().split("\n") if target.is_file() else []
        if arguments.since and target.is_file():
            if row["file"] not in maps:
                maps[row["file"]] = line_map(row["file"], arguments.since)
            mapping, old_lines = maps[row["file"]]
            if mapping is not None and row["line"] <= len(old_lines) and \
                    old_lines[row["line"] - 1] == row["old"] and row["line"] in mapping:
                number = mapping[row["line"]]
                if number <= len(lines) and lines[number - 1] == row["old"]:
                    if number != row["line"]:
                        print(f"{row['id']} {row['file']}:{row['line']} moved to line {number} "
                              f"(diff since {arguments.since})")
                    row["line"] = number
                    kept.append(row)
                    continue
        if row["line"] <= len(lines) and lines[row["line"] - 1] == row["old"]:
            kept.append(row)
            continue
        if arguments.since:
            print(f"{row['id']} {row['file']}:{row['line']} is not placed by the diff since "
                  f"{arguments.since}, check the line below")
        found = [number for number, text in enumerate(lines, 1) if text == row["old"]]
        if not found:
            print(f"{row['id']} {row['file']}:{row['line']} line is gone, row dropped")
            continue
        nearest = min(found, key=lambda number: abs(number - row["line"]))
        print(f"{row['id']} {row['file']}:{row['line']} moved to line {nearest}" +
              (f", check it: the text is on lines {found}" if len(found) > 1 else ""))
        row["line"] = nearest
        kept.append(row)
    write_table(arguments.table, kept)
    return 0


# ----------------------------------------------------------------------------
# run
# ----------------------------------------------------------------------------


def read_tests(path):
    listed, _ = read_list(path)
    return {test.name: [test.filelist, test.top, test.seed] + test.plusargs for test in listed}


def prepare_copy(folder, row=None):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for tree in ("rtl", "dv", "sw"):
        shutil.copytree(tree, folder / tree)
    if row is None:
        return None
    target = folder / row["file"]
    if not target.is_file():
        return "line is gone (file missing)"
    lines = target.read_text().split("\n")
    if row["line"] > len(lines) or lines[row["line"] - 1] != row["old"]:
        return "line is gone (text differs)"
    lines[row["line"] - 1] = row["new"]
    target.write_text("\n".join(lines))
    return None


def simulate(hook, folder, test, timeout, compile_only):
    filelist, top, seed, *plusargs = test
    log = folder / ("compile.log" if compile_only else "run.log")
    environment = dict(os.environ, SIM_COMPILE_ONLY="1" if compile_only else "0")
    process = subprocess.Popen([hook, filelist, top, seed, str(log.resolve())] + plusargs,
                               cwd=folder, env=environment, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout", log
    return ("pass" if process.returncode == 0 else "fail"), log


def prove(row, root, timeout):
    command = [sys.executable, str(Path(__file__).resolve().parent / "mutant_sby.py"), row["id"],
               "--work", str(root / "sby"), "--timeout", str(timeout)]
    result = subprocess.run(command, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    lines = (result.stdout + result.stderr).strip().splitlines()
    detail = lines[-1] if lines else f"mutant_sby.py exit {result.returncode}, no output"
    if result.returncode == 0 and " PASS " in detail:
        return row, "EQUIVALENT", detail
    return row, "PROOF-FAIL", detail


def run_row(row, tests, hook, root, timeout, proof_timeout):
    if row["test"] not in tests:
        return row, "NO-TEST", f"test '{row['test']}' is not in the test list"
    folder = root / row["id"]
    problem = prepare_copy(folder, row)
    if problem:
        return row, "LINE-GONE", problem
    outcome, log = simulate(hook, folder, tests[row["test"]], timeout, True)
    if outcome != "pass":
        return row, "BUILD-ERROR", f"see {log}"
    outcome, log = simulate(hook, folder, tests[row["test"]], timeout, False)
    if outcome == "timeout":
        return row, "TIMEOUT", f"wall-clock limit of {timeout} s, not a kill"
    if outcome == "fail":
        text = log.read_text(errors="replace") if log.exists() else ""
        first = next((line for line in text.splitlines() if "ERROR" in line or "FATAL" in line),
                     "no TEST PASSED line")
        return row, "KILLED", first.strip()[:100]
    # A row with a miter is equivalent only when its proof passes in this run
    if row["id"] in PROOFS:
        return prove(row, root, proof_timeout)
    if row["reason"].startswith("equivalent:"):
        return row, "ARGUED", "no proof in this run: " + row["reason"][12:100]
    if row["reason"].startswith("waived:"):
        return row, "WAIVED", row["reason"][:100]
    return row, "SURVIVED", f"see {log}"


def run(arguments):
    rows = read_table(arguments.table)
    units = list(arguments.units)
    if arguments.units_file:
        if not Path(arguments.units_file).is_file():
            print(f"mutants: {arguments.units_file} is missing")
            return 1
        for raw in Path(arguments.units_file).read_text().splitlines():
            units += raw.split("#", 1)[0].split()
        if not units:
            print(f"mutants: no unit listed in {arguments.units_file}, nothing to run")
            return 0
    selected = [row for row in rows if row["unit"] in units]
    if arguments.ids:
        selected = [row for row in selected if row["id"] in arguments.ids]
    missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
    if missing or not selected:
        print(f"mutants: no rows for {', '.join(missing or units)} in {arguments.table}")
        return 1

    tests = read_tests(arguments.tests)
    hook = str(Path(arguments.hook).resolve())
    root = Path(arguments.work)
    times = read_times(arguments.times)

    # Every test named must pass on the unchanged RTL. A pass recorded by the
    # test runner on the same sources stands; any other test runs in the pool
    # with the mutants, longest first, and a failure voids every verdict.
    def baseline(name):
        folder = root / f"baseline_{name}"
        prepare_copy(folder)
        outcome, log = simulate(hook, folder, tests[name], arguments.timeout, False)
        return name, outcome, log

    names = sorted({row["test"] for row in selected if row["test"] in tests})
    recorded = read_results(arguments.baseline_results, hook)
    reused = [name for name in names if recorded.get(name) == "PASS"]
    if reused:
        print(f"baselines: {len(reused)} of {len(names)} tests passed on the same sources in "
              f"{arguments.baseline_results} ({' '.join(reused)})")
    jobs = [(expected_seconds(times, name), "baseline", name) for name in names
            if name not in reused]
    jobs += [(expected_seconds(times, row["test"]), "mutant", row) for row in selected]
    jobs.sort(key=lambda job: -job[0])
    with ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = [pool.submit(baseline, item) if kind == "baseline" else
                   pool.submit(run_row, item, tests, hook, root, arguments.timeout,
                               arguments.proof_timeout)
                   for _, kind, item in jobs]
        outcomes = [future.result() for future in futures]
    baselines = [outcome for (_, kind, _), outcome in zip(jobs, outcomes) if kind == "baseline"]
    results = [outcome for (_, kind, _), outcome in zip(jobs, outcomes) if kind == "mutant"]
    position = {row["id"]: index for index, row in enumerate(selected)}
    results.sort(key=lambda result: position[result[0]["id"]])

    failures = 0
    for name, outcome, log in baselines:
        if outcome != "pass":
            print(f"BASELINE-FAIL {name}: {outcome}, see {log}")
            failures += 1
    if failures:
        print(f"mutants: {failures} tests fail without a mutant")
        return 1

    counts = {}
    with open(root / "results.tsv", "w") as summary:
        for row, verdict, detail in results:
            counts[verdict] = counts.get(verdict, 0) + 1
            line = f"{verdict:11} {row['id']} {row['file']}:{row['line']} {row['operator']} " \
                   f"{row['test']}  {detail}"
            print(line)
            summary.write(f"{row['id']}\t{verdict}\t{detail}\n")
    # Only a kill, a miter proof that passed here or a waiver counts. An
    # equivalence argued without a miter fails the step like any survivor.
    killed = counts.get("KILLED", 0)
    accepted = ("KILLED", "EQUIVALENT", "WAIVED")
    others = ", ".join(f"{count} {verdict.lower()}" for verdict, count in sorted(counts.items())
                       if verdict != "KILLED")
    print(f"mutants: {killed} killed of {len(results)}" + (f", {others}" if others else ""))
    status = 0
    open_rows = [row["id"] for row, verdict, _ in results if verdict not in accepted]
    if open_rows:
        print(f"mutants: {len(open_rows)} rows neither killed, proved equivalent nor waived "
              f"({' '.join(open_rows)})")
        status = 1
    waived = sum(1 for row in rows if row["reason"].startswith("waived:"))
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows waived in {arguments.table}, at most {MAX_WAIVED} allowed")
        status = 1
    return status


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="draw lines and append rows")
    draw_parser.add_argument("files", nargs="+", help="unit RTL files")
    draw_parser.add_argument("--table", default="dv/mutants.tsv")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--since", metavar="REV",
                             help="draw only lines added or changed since this git revision")

    renumber_parser = commands.add_parser("renumber", help="follow moved lines, drop gone ones")
    renumber_parser.add_argument("--table", default="dv/mutants.tsv")
    renumber_parser.add_argument("--since", metavar="REV",
                                 help="follow each line through the diff since this git "
                                      "revision, where the table's lines were last right")

    run_parser = commands.add_parser("run", help="apply rows to copies and run their tests")
    run_parser.add_argument("units", nargs="*", help="units whose rows run")
    run_parser.add_argument("--units-file", help="file with one unit a line")
    run_parser.add_argument("--ids", nargs="*", help="only these rows")
    run_parser.add_argument("--table", default="dv/mutants.tsv")
    run_parser.add_argument("--tests", default="dv/tests.list")
    run_parser.add_argument("--hook", default=os.environ.get("SIM_RUN", "tools/sim_run.sh"))
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=available_cores())
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--proof-timeout", type=int, default=600,
                            help="wall-clock limit of one miter proof in seconds")
    run_parser.add_argument("--times", default="scripts/test_times.tsv",
                            help="expected processor seconds per test, for the order")
    run_parser.add_argument("--baseline-results", metavar="FILE",
                            help="verdicts of a test run; its passes on the same sources "
                                 "stand as baselines")

    arguments = parser.parse_args()
    if arguments.command == "draw":
        return draw(arguments)
    if arguments.command == "renumber":
        return renumber(arguments)
    if not arguments.units and not arguments.units_file:
        parser.error("run needs units or --units-file")
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
