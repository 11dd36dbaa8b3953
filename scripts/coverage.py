#!/usr/bin/env python3
# ============================================================================
# coverage.py : Line, branch and cover point coverage in Verilator
# ============================================================================

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import available_cores, build_key, expected_seconds, log_verdict, read_lists, \
    read_times, run_hook, unexpected_error  # noqa: E402

VERILATOR_OPTIONS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                     "-Wno-ENUMVALUE", "-O1", "--coverage-line", "--coverage-user"]

# The generated C++ is compiled unoptimized. With optimization the tracker
# bench took 1,020 processor seconds to compile against 150, and the top-level
# bench did not finish one of its two compile units in 1,380 against 431 for
# all of it, while the runs take three to four times as long unoptimized.
COMPILE_OPTIONS = "OPT_FAST=-O0 OPT_SLOW=-O0"

# clang compiles the generated C++ in about half the processor time of g++
# at -O0 (75 against 147 s for one compile unit of the top-level bench), so
# it is taken where installed. Its coroutines need C++20, and it reads the
# precompiled header by its .gch name.
CLANG_NAMES = ["clang++-19", "clang++"]


def compiler():
    """Name of the C++ compiler, its make variables and its Verilator options."""
    for name in CLANG_NAMES:
        if shutil.which(name):
            return name, (f" CXX={name} LINK={name} CFG_CXXFLAGS_PCH_I=-include-pch"
                          " CFG_GCH_IF_CLANG=.gch"
                          " CFG_CXXFLAGS_COROUTINES=-std=gnu++20"), \
                ["-CFLAGS", "-Wno-unknown-warning-option"]
    return "c++", "", []

SCOPE_FILE = "dv/coverage.vlt"
TARGET_PERCENT = 90.0

# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


class Point:
    def __init__(self, fields, count):
        self.fields = fields
        self.count = count
        self.file = fields.get("f", "")
        self.kind = fields.get("t", "")
        self.line = int(fields.get("l", "0"))
        self.column = fields.get("n", "")
        self.label = fields.get("o", "")
        self.hierarchy = fields.get("h", "")

    def lines(self):
        spans = self.fields.get("S")
        if not spans:
            return [self.line]
        result = []
        for span in spans.split(","):
            low, _, high = span.partition("-")
            result.extend(range(int(low), int(high or low) + 1))
        return result


def read_points(path, problems):
    """Points of one coverage.dat; a line that does not parse is a problem."""
    points = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = POINT_LINE.match(raw)
        if not match:
            problems.append(f"{path}:{number}: cannot parse coverage line")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                problems.append(f"{path}:{number}: cannot parse coverage field '{item}'")
                break
            fields[key] = value
        else:
            points.append(Point(fields, int(match.group(2))))
    return points


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------


class Exclusion:
    def __init__(self, kind, where, reason, origin):
        self.kind = kind
        self.where = where
        self.reason = reason
        self.origin = origin
        self.used = 0
        self.file, _, lines = where.partition(":")
        self.lines = None
        if kind in ("line", "branch") and lines:
            self.lines = set()
            for span in lines.split(","):
                low, _, high = span.partition("-")
                self.lines.update(range(int(low), int(high or low) + 1))

    def matches_line(self, file, line):
        if not fnmatch.fnmatch(file, self.file):
            return False
        return self.lines is None or line in self.lines


def read_exclusions(path, problems):
    exclusions = []
    if not Path(path).is_file():
        problems.append(f"exclusion file {path} is missing")
        return exclusions
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        words = raw.split(None, 2)
        origin = f"{path}:{number}"
        if len(words) < 3 or words[0] not in ("line", "branch", "cover", "test"):
            problems.append(f"{origin}: cannot parse '{raw.strip()}' "
                            "(expected: line|branch|cover|test WHERE REASON)")
            continue
        if words[0] in ("line", "branch") and not re.fullmatch(r"[^:\s]+(:\d+(-\d+)?(,\d+(-\d+)?)*)?",
                                                    words[1]):
            problems.append(f"{origin}: cannot parse place '{words[1]}'")
            continue
        exclusions.append(Exclusion(words[0], words[1], words[2].strip(), origin))
    return exclusions


# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------


class Build:
    def __init__(self, key, filelist, top, folder):
        self.key = key
        self.filelist = filelist
        self.top = top
        self.folder = folder
        self.done = False
        self.ok = False
        self.reason = ""
        self.processor = 0.0
        self.tests = []


class Work:
    """Builds first, largest first, and the tests of finished builds.

    A build compiles with the jobs that no test or other build holds when it
    starts, and at least one. A second build may start while the first one
    runs, so that the single-threaded conversion of one build overlaps the
    compile of another instead of leaving a core idle.
    """

    def __init__(self, builds, times, jobs):
        self.builds = sorted(builds, key=lambda build: -len(build.tests))
        self.times = times
        self.jobs = jobs
        self.ready = []
        self.running_builds = 0
        self.build_jobs = 0
        self.running_tests = 0
        self.condition = threading.Condition()

    def take(self):
        """Returns (kind, item, compile jobs)."""
        with self.condition:
            while True:
                if self.builds:
                    share = max(1, self.jobs - self.running_tests - self.build_jobs)
                    self.running_builds += 1
                    self.build_jobs += share
                    return "build", self.builds.pop(0), share
                if self.ready:
                    self.ready.sort(key=lambda test: -expected_seconds(self.times, test.name))
                    self.running_tests += 1
                    return "test", self.ready.pop(0), 1
                if self.running_builds == 0:
                    return None, None, 0
                self.condition.wait()

    def built(self, build, share):
        with self.condition:
            self.running_builds -= 1
            self.build_jobs -= share
            build.done = True
            if build.ok:
                self.ready.extend(build.tests)
            self.condition.notify_all()

    def tested(self):
        with self.condition:
            self.running_tests -= 1
            self.condition.notify_all()


def run_build(build, log_dir, timeout, jobs):
    if build.folder.exists():
        shutil.rmtree(build.folder)
    build.folder.mkdir(parents=True)
    _, make_variables, compile_flags = compiler()
    command = ["verilator"] + VERILATOR_OPTIONS + compile_flags + [
        "-MAKEFLAGS", COMPILE_OPTIONS + make_variables] + [
        SCOPE_FILE, "-f", build.filelist, "--top-module", build.top, "-Mdir", str(build.folder),
        "--build-jobs", str(jobs), "--verilate-jobs", "1"]
    log = log_dir / f"build_{build.key}.log"
    # The simulator's runtime library is the same in every build, so a compiler
    # cache, where installed, compiles it once
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str((build.folder.parent.parent / "ccache").resolve())
    status, _, processor = run_hook(command, log, timeout, environment)
    build.processor = processor or 0.0
    binary = build.folder / f"V{build.top}"
    if status is None:
        build.reason = f"build reached the wall-clock limit of {timeout} s"
    elif status != 0 or not binary.exists():
        build.reason = f"build failed (exit {status}, log {log})"
    else:
        build.ok = True


def run_test(test, build, log_dir, data_dir, timeout):
    log = log_dir / f"{test.name}.log"
    data = data_dir / f"{test.name}.dat"
    for stale in (log, data):
        if stale.exists():
            stale.unlink()
    # Seed 0 would let the simulator draw its own; the list gives fixed ones.
    # Every variable starts at zero. This simulator has two states, so a reset
    # driven low at time zero may have no edge, and from a random start the
    # asynchronously reset flops keep their random values until the first
    # clock, which the benches' reset checks see. From zero no clock edge or
    # valid comes before the reset takes effect. The random start states are
    # run by make test.
    command = [str(build.folder / f"V{build.top}"), f"+verilator+seed+{int(test.seed) + 1}",
               "+verilator+rand+reset+0", f"+verilator+coverage+file+{data}"] + test.plusargs
    # Verilator stops at the first $error. A known failure must run on to the
    # testbench's closing count, so that its other checks are seen.
    if test.xfail:
        command.append("+verilator+error+limit+100")
    status, elapsed, processor = run_hook(command, log, timeout)
    reason = ""
    if status is None:
        reason = f"wall-clock limit of {timeout} s"
    elif status != 0:
        reason = f"exit {status}"
    else:
        reason = log_verdict(log) or ""
        if not reason and "%Error" in log.read_text(errors="replace"):
            reason = "error in log"
    if not data.exists() and not reason:
        reason = "no coverage data written"
    return reason, elapsed, processor or 0.0, data if data.exists() else None


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------


def unit_of(file):
    parts = Path(file).parts
    if len(parts) > 2 and parts[0] == "rtl":
        return f"rtl/{parts[1]}"
    return "rtl"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(points, exclusions):
    """Per-unit line and branch counts, merged over instances and runs."""
    lines = {}
    branches = {}
    for point in points:
        if not point.file.startswith("rtl/"):
            continue
        if point.kind == "line":
            for line in point.lines():
                key = (point.file, line)
                lines[key] = lines.get(key, 0) + point.count
        elif point.kind == "branch":
            key = (point.file, point.line, point.column, point.label)
            branches[key] = branches.get(key, 0) + point.count
    units = {}
    seen_units = {unit_of(key[0]) for table in (lines, branches) for key in table}
    excluded = {"line": 0, "branch": 0}
    missed = {"line": [], "branch": []}
    for kind, table in (("line", lines), ("branch", branches)):
        for key, count in table.items():
            file, line = key[0], key[1]
            # A line exclusion also takes the branches on its lines
            rule = next((rule for rule in exclusions
                         if rule.kind in (kind, "line") and rule.matches_line(file, line)), None)
            if rule is not None:
                rule.used += 1
                excluded[kind] += 1
                continue
            row = units.setdefault(unit_of(file), {"line": [0, 0], "branch": [0, 0]})
            row[kind][1] += 1
            if count > 0:
                row[kind][0] += 1
            else:
                missed[kind].append(key)
    return units, excluded, missed, seen_units


def expected_units():
    """Every folder of rtl/ with a procedural block.

    A folder of wiring alone (the top level) gives Verilator no line or
    branch point, so it is not expected in the table.
    """
    procedural = re.compile(r"\balways(_ff|_comb|_latch)?\b")
    return {f"rtl/{folder.name}" for folder in Path("rtl").iterdir()
            if folder.is_dir() and any(procedural.search(path.read_text(errors="replace"))
                                       for path in folder.glob("*.sv"))}


def cover_points(points):
    """Cover properties by module and label, hit counts summed."""
    covers = {}
    for point in points:
        if point.kind != "user":
            continue
        module = point.fields.get("page", "").partition("/")[2] or Path(point.file).stem
        name = f"{module}.{point.label}"
        entry = covers.setdefault(name, [0, point.file, point.line])
        entry[0] += point.count
    return covers


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point coverage.")
    parser.add_argument("tests", nargs="*", help="names of tests to run (default: all)")
    parser.add_argument("--list", action="append",
                        help="test list, given once a list (default: dv/tests.list)")
    parser.add_argument("--select", metavar="FILE",
                        help="run only the tests named in FILE, one a line")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=available_cores())
    parser.add_argument("--times", default="scripts/test_times.tsv")
    parser.add_argument("--timeout", type=int, default=2400, help="wall-clock seconds per step")
    parser.add_argument("--skip-xfail", action="store_true",
                        help="leave out the tests that the list marks as known failures")
    arguments = parser.parse_args()
    start = time.monotonic()

    problems = []
    for program in ("verilator", "verilator_coverage"):
        if shutil.which(program) is None:
            problems.append(f"{program} is not on PATH")
    lists = list(dict.fromkeys(arguments.list or ["dv/tests.list"]))
    for path in lists:
        if not Path(path).is_file():
            problems.append(f"test list {path} is missing")
    if arguments.select and not Path(arguments.select).is_file():
        problems.append(f"selection {arguments.select} is missing")
    if not Path(SCOPE_FILE).is_file():
        problems.append(f"{SCOPE_FILE} is missing")
    exclusions = read_exclusions(arguments.exclusions, problems)
    if problems:
        for problem in problems:
            print(f"FAIL   {problem}")
        print("coverage: FAIL")
        return 1

    tests, list_problems = read_lists(lists)
    problems.extend(list_problems)
    wanted = set(" ".join(arguments.tests).split())
    selected = set()
    if arguments.select:
        for raw in Path(arguments.select).read_text().splitlines():
            selected.update(raw.split("#", 1)[0].split())
        if not selected:
            problems.append(f"selection {arguments.select} names no test")
    for chosen, origin in ((selected, arguments.select), (wanted, "the command line")):
        if not chosen:
            continue
        for name in sorted(chosen - {test.name for test in tests}):
            problems.append(f"{name} of {origin}: not in {' '.join(lists)}")
        tests = [test for test in tests if test.name in chosen]
    times = read_times(arguments.times)
    skipped = []
    if arguments.skip_xfail:
        skipped = sorted(test.name for test in tests if test.xfail)
        tests = [test for test in tests if not test.xfail]
    left_out = []
    for rule in exclusions:
        if rule.kind != "test":
            continue
        names = [test.name for test in tests
                 if fnmatch.fnmatch(test.name, rule.where) or test.filelist == rule.where]
        rule.used += len(names)
        left_out.extend(f"{name} ({rule.origin})" for name in names)
        tests = [test for test in tests if test.name not in names]
    if not tests and not problems:
        problems.append("no test selected")

    out = Path(arguments.out)
    log_dir = out / "logs"
    data_dir = out / "runs"
    for folder in (log_dir, data_dir):
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)

    builds = {}
    for test in tests:
        key = build_key(test)
        if key not in builds:
            builds[key] = Build(key, test.filelist, test.top, out / "build" / key)
        builds[key].tests.append(test)
    by_test = {test.name: builds[build_key(test)] for test in tests}

    print(f"C++ compiler of the builds: {compiler()[0]}", flush=True)
    work = Work(list(builds.values()), times, max(1, arguments.jobs))
    lock = threading.Lock()
    failed = []
    known = []
    data_files = []
    processor = {"build": 0.0, "run": 0.0}

    def worker():
        while True:
            kind, item, share = work.take()
            if kind is None:
                return
            if kind == "build":
                try:
                    run_build(item, log_dir, arguments.timeout, share)
                except OSError as error:
                    item.reason = f"build did not start: {error}"
                with lock:
                    processor["build"] += item.processor
                    state = "BUILT " if item.ok else "FAIL  "
                    detail = f"  ({item.reason})" if item.reason else ""
                    print(f"{state} {item.top} from {item.filelist}, cpu {item.processor:.1f} s"
                          f"{detail}", flush=True)
                    if not item.ok:
                        failed.extend(test.name for test in item.tests)
                work.built(item, share)
                continue
            try:
                reason, elapsed, spent, data = run_test(item, by_test[item.name], log_dir,
                                                        data_dir, arguments.timeout)
            except OSError as error:
                reason, elapsed, spent, data = f"run did not start: {error}", 0.0, 0.0, None
            with lock:
                processor["run"] += spent
                if data is not None:
                    data_files.append(data)
                if item.xfail and not reason:
                    state = "XPASS"
                elif item.xfail and reason.startswith("exit "):
                    unexpected = unexpected_error(log_dir / f"{item.name}.log", item.xfail)
                    state = "XFAIL" if unexpected is None else "FAIL"
                    if unexpected:
                        reason = f"{reason}, {unexpected}"
                elif reason:
                    state = "FAIL"
                else:
                    state = "PASS"
                if state == "FAIL":
                    failed.append(item.name)
                elif state != "PASS":
                    known.append(f"{state} {item.name}")
                detail = f"  ({reason})" if reason else ""
                print(f"{state:6} {item.name}  {elapsed:.1f} s, cpu {spent:.1f} s{detail}",
                      flush=True)
            work.tested()

    threads = [threading.Thread(target=worker) for _ in range(max(1, arguments.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Merge
    merged = out / "coverage.dat"
    if merged.exists():
        merged.unlink()
    if not data_files:
        problems.append("no coverage data from any run")
    else:
        command = ["verilator_coverage", "--write", str(merged)] + sorted(map(str, data_files))
        status, _, spent = run_hook(command, log_dir / "merge.log", arguments.timeout)
        processor["merge"] = spent or 0.0
        if status != 0 or not merged.exists():
            problems.append(f"merge failed (exit {status}, log {log_dir / 'merge.log'})")
    if problems or not merged.exists():
        return finish(out, [], problems, failed, known, processor, start, skipped, left_out)

    points = read_points(merged, problems)
    annotate = out / "annotated"
    shutil.rmtree(annotate, ignore_errors=True)
    status, _, spent = run_hook(["verilator_coverage", "--annotate", str(annotate),
                                 "--annotate-min", "1", str(merged)],
                                log_dir / "annotate.log", arguments.timeout)
    processor["merge"] = processor.get("merge", 0.0) + (spent or 0.0)
    if status != 0:
        problems.append(f"annotation failed (exit {status}, log {log_dir / 'annotate.log'})")

    report = []
    units, excluded, missed, seen_units = tally(points, exclusions)
    # A unit, or a kind of point, that the data lacks is a missing section of
    # the report, not a zero
    if not units:
        problems.append("no RTL line or branch point in the coverage data")
    for kind in ("line", "branch"):
        if not any(point.kind == kind and point.file.startswith("rtl/") for point in points):
            problems.append(f"report section missing: no {kind} point of the RTL in the data")
    absent = sorted(expected_units() - seen_units)
    unit_notes = []
    for unit in absent:
        message = f"report section missing: no coverage point of {unit}"
        if wanted:
            unit_notes.append(f"note: {message}")
        else:
            problems.append(message)
    report.append("Line and branch coverage of the RTL, merged over every run:")
    report.append("")
    report.append(f"{'unit':<14} {'lines':>13} {'%':>7} {'branches':>13} {'%':>7}")

    def row_text(name, line_counts, branch_counts):
        return (f"{name:<14} {line_counts[0]:>6}/{line_counts[1]:<6} {percent(*line_counts):>7.1f} "
                f"{branch_counts[0]:>6}/{branch_counts[1]:<6} {percent(*branch_counts):>7.1f}")

    totals = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        row = units[unit]
        for kind in totals:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        report.append(row_text(unit, row["line"], row["branch"]))
    report.append(row_text("total", totals["line"], totals["branch"]))
    report.append(f"excluded by {arguments.exclusions}: {excluded['line']} lines, "
                  f"{excluded['branch']} branches")
    report.append("")
    for kind in ("line", "branch"):
        figure = percent(*totals[kind])
        state = "met" if figure >= TARGET_PERCENT else "missed"
        report.append(f"{kind} target {TARGET_PERCENT:.0f} %: {figure:.1f} % {state}")
        if state == "missed":
            problems.append(f"{kind} coverage {figure:.1f} % is below the target of "
                            f"{TARGET_PERCENT:.0f} %")
    report.extend(unit_notes)
    report.append("")

    covers = cover_points(points)
    if not covers:
        problems.append("no cover point in the coverage data")
    report.append("Cover points, hits merged over every run and instance:")
    report.append("")
    width = max([len(name) for name in covers] + [10])
    unhit = []
    for name in sorted(covers):
        count, file, line = covers[name]
        rule = next((rule for rule in exclusions
                     if rule.kind == "cover" and fnmatch.fnmatch(name, rule.where)), None)
        note = ""
        if count == 0:
            if rule is None:
                note = "UNHIT"
                unhit.append(name)
            else:
                rule.used += 1
                note = f"unhit, excluded ({rule.origin})"
        report.append(f"{name:<{width}} {count:>9}  {note}".rstrip())
    report.append("")
    # A run of tests named on the command line may leave an exclusion unused,
    # and a selection may leave out the tests of a test exclusion; a whole
    # list or selection must use every other exclusion
    for rule in exclusions:
        if rule.used == 0:
            message = f"{rule.origin}: exclusion '{rule.where}' matches nothing"
            if wanted or (selected and rule.kind == "test"):
                report.append(f"note: {message}")
            else:
                problems.append(message)
    for name in unhit:
        problems.append(f"cover point {name} is not hit and not excluded")

    missed_path = out / "missed.txt"
    with open(missed_path, "w") as handle:
        for kind in ("line", "branch"):
            for key in sorted(missed[kind]):
                handle.write(f"{kind} {key[0]}:{key[1]}" +
                             (f" column {key[2]} {key[3]}" if kind == "branch" else "") + "\n")
    report.append(f"unhit lines and branches: {missed_path}, annotated sources: {annotate}")
    return finish(out, report, problems, failed, known, processor, start, skipped, left_out)


def finish(out, report, problems, failed, known, processor, start, skipped=(), left_out=()):
    lines = list(report)
    if skipped:
        lines.append(f"not run (known failures): {len(skipped)} ({', '.join(skipped)})")
    if left_out:
        lines.append(f"not run (excluded): {len(left_out)} ({', '.join(left_out)})")
    for name in failed:
        problems.append(f"test {name} failed under coverage (log {out / 'logs' / (name + '.log')})")
    if known:
        lines.append(f"known issues: {len(known)} ({', '.join(sorted(known))})")
    total = sum(processor.values())
    parts = ", ".join(f"{name} {seconds:.0f} s" for name, seconds in processor.items())
    lines.append(f"processor time: {total:.0f} s ({parts}), wall {time.monotonic() - start:.0f} s")
    for problem in problems:
        lines.append(f"FAIL   {problem}")
    lines.append("coverage: " + ("FAIL" if problems else "PASS"))
    text = "\n".join(lines) + "\n"
    out.mkdir(parents=True, exist_ok=True)
    (out / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
