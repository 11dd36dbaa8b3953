#!/usr/bin/env python3
# ============================================================================
# run_tests.py : Run the tests of dv/tests.list in parallel
# ============================================================================

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------


class Test:
    def __init__(self, name, filelist, top, seed, plusargs, xfail, line_number):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.xfail = xfail
        self.line_number = line_number


def read_list(path):
    tests = []
    problems = []
    for line_number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        xfail = words[-1] == "xfail"
        if xfail:
            words = words[:-1]
        if len(words) < 4 or not re.fullmatch(r"\d+", words[3]):
            problems.append(f"{path}:{line_number}: cannot parse '{raw.strip()}'")
            continue
        plusargs = words[4:]
        bad = [word for word in plusargs if not word.startswith("+")]
        if bad:
            problems.append(f"{path}:{line_number}: not a plusarg: {' '.join(bad)}")
            continue
        tests.append(Test(words[0], words[1], words[2], words[3], plusargs, xfail, line_number))
    names = [test.name for test in tests]
    for name in sorted({name for name in names if names.count(name) > 1}):
        problems.append(f"{path}: test name {name} appears more than once")
    return tests, problems


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------


def log_verdict(log_path):
    try:
        text = Path(log_path).read_text(errors="replace")
    except OSError:
        return "no log"
    lines = text.splitlines()
    if any("ERROR" in line or "FATAL" in line for line in lines):
        return "error in log"
    if not any("TEST PASSED" in line for line in lines):
        return "no TEST PASSED line"
    return None


def run_one(test, hook, log_dir, timeout):
    log_path = log_dir / f"{test.name}.log"
    if log_path.exists():
        log_path.unlink()
    if not Path(test.filelist).is_file():
        return test, False, f"file list {test.filelist} missing", 0.0, log_path
    command = [hook, test.filelist, test.top, test.seed, str(log_path)] + test.plusargs
    start = time.monotonic()
    try:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return test, False, f"wall-clock limit of {timeout} s", time.monotonic() - start, \
                log_path
    except OSError as error:
        return test, False, f"hook did not start: {error}", 0.0, log_path
    elapsed = time.monotonic() - start
    if output:
        with open(log_path, "ab") as log:
            log.write(output)
    if process.returncode < 0:
        return test, False, f"killed by signal {-process.returncode}", elapsed, log_path
    verdict = log_verdict(log_path)
    if process.returncode != 0:
        return test, False, f"exit {process.returncode}" + (f", {verdict}" if verdict else ""), \
            elapsed, log_path
    if verdict:
        return test, False, verdict, elapsed, log_path
    return test, True, "", elapsed, log_path


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list.")
    parser.add_argument("tests", nargs="*", help="names of tests to run (default: all)")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--hook", default=os.environ.get("SIM_RUN", "tools/sim_run.sh"))
    parser.add_argument("--log-dir", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    arguments = parser.parse_args()

    if not Path(arguments.list).is_file():
        print(f"test list {arguments.list} is missing")
        print("0 passed, 1 failed")
        return 1
    tests, problems = read_list(arguments.list)
    for problem in problems:
        print(f"FAIL   {problem}")

    wanted = set(" ".join(arguments.tests).split())
    if wanted:
        unknown = sorted(wanted - {test.name for test in tests})
        for name in unknown:
            print(f"FAIL   {name}: not in {arguments.list}")
            problems.append(name)
        tests = [test for test in tests if test.name in wanted]
    if not tests and not problems:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    log_dir = Path(arguments.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    passed = 0
    failed = len(problems)
    known = []
    with ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = [pool.submit(run_one, test, arguments.hook, log_dir, arguments.timeout)
                   for test in tests]
        for future in as_completed(futures):
            test, success, reason, elapsed, log_path = future.result()
            if test.xfail:
                status = "XPASS" if success else "XFAIL"
                known.append(f"{status} {test.name}")
            elif success:
                status = "PASS"
                passed += 1
            else:
                status = "FAIL"
                failed += 1
            detail = f"  ({reason}, log {log_path})" if reason else ""
            if status == "XFAIL":
                detail = f"  known issue ({reason})"
            print(f"{status:6} {test.name}  {elapsed:.1f} s{detail}", flush=True)

    if known:
        print(f"known issues: {len(known)} ({', '.join(sorted(known))})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
