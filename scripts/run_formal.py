#!/usr/bin/env python3
# ============================================================================
# run_formal.py : Run every SymbiYosys proof and read its verdict
# ============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TOOLS = ["sby", "yosys", "yosys-smtbmc", "yices-smt2", "yosys-abc"]
RUNNING = set()

# ----------------------------------------------------------------------------
# Proof files
# ----------------------------------------------------------------------------


def read_tasks(path):
    """Tasks of a .sby file with their mode, depth and engine."""
    text = path.read_text()
    section = None
    tasks = []
    options = {}
    engines = []
    tags = {}
    for raw in text.splitlines():
        line = raw.split("#", 1)[0].rstrip()
        if not line.strip():
            continue
        header = re.match(r"^\[(\w+)\]$", line.strip())
        if header:
            section = header.group(1)
            continue
        if section == "tasks":
            words = line.split()
            tasks.append(words[0])
            tags[words[0]] = set(words)
        elif section == "options":
            match = re.match(r"^(?:(\w+):\s*)?(\w+)\s+(\S+)$", line.strip())
            if match:
                task, key, value = match.groups()
                options.setdefault(task, {})[key] = value
        elif section == "engines":
            match = re.match(r"^(?:([~\w ]+):\s*)?(.+)$", line.strip())
            engines.append((match.group(1), match.group(2)))
    if not tasks:
        tasks = [None]
    result = []
    for task in tasks:
        merged = dict(options.get(None, {}))
        merged.update(options.get(task, {}))
        if "mode" not in merged:
            raise SystemExit(f"formal: {path}: task {task} has no mode")
        names = tags.get(task, {task})
        engine = ", ".join(text for owner, text in engines if selected(owner, names))
        result.append({"file": path, "task": task, "mode": merged["mode"],
                       "depth": merged.get("depth", "20"), "engine": engine})
    return result


def selected(owner, names):
    """Whether a task with these names takes a line with this selector."""
    if owner is None:
        return True
    for word in owner.split():
        if word.startswith("~") and word[1:] not in names:
            return True
        if not word.startswith("~") and word in names:
            return True
    return False


def kind_text(proof):
    if proof["mode"] == "prove":
        closed = "pdr" if "pdr" in proof["engine"] else f"k-induction, depth {proof['depth']}"
        return f"full proof ({closed} closed), {proof['engine']}"
    if proof["mode"] == "bmc":
        return f"bounded, depth {proof['depth']} cycles from reset, {proof['engine']}"
    if proof["mode"] == "cover":
        return f"reach check, every cover within {proof['depth']} cycles, {proof['engine']}"
    return f"mode {proof['mode']}"


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------


def descendants(root):
    """Process ids below root, read from /proc."""
    children = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            except OSError:
                continue
            children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    pending = [root]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def stop_tree(root):
    """Kill sby and every solver under it; sby starts its engines in groups of their own."""
    for pid in [root] + descendants(root):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_one(proof, work, limit):
    name = proof["file"].stem + (f"_{proof['task']}" if proof["task"] else "")
    folder = work / name
    if folder.exists():
        shutil.rmtree(folder)
    command = ["sby", "-f", "-d", str(folder), str(proof["file"])]
    if proof["task"]:
        command.append(proof["task"])
    start = time.monotonic()
    log_path = work / f"{name}.log"
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        RUNNING.add(process)
        try:
            process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            stop_tree(process.pid)
            process.wait()
            timed_out = True
        RUNNING.discard(process)
    seconds = time.monotonic() - start
    verdict = None
    for line in log_path.read_text(errors="replace").splitlines():
        match = re.search(r"DONE \((\w+), rc=(\d+)\)", line)
        if match:
            verdict = match.group(1)
    if timed_out:
        verdict = "TIMEOUT"
    elif verdict is None:
        verdict = "UNPARSED"
    return name, verdict, seconds, log_path


def cover_steps(log_path):
    """Step at which each cover of a reach task was first reached."""
    steps = {}
    for line in log_path.read_text(errors="replace").splitlines():
        match = re.search(r"Reached cover statement in step (\d+) at \S+: (\S+)", line)
        if match:
            name = match.group(2).rsplit(".", 1)[-1]
            steps.setdefault(name, int(match.group(1)))
    return steps


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of formal/.")
    parser.add_argument("--dir", default="formal")
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=600, help="wall-clock limit per task in seconds")
    parser.add_argument("--deep", action="store_true",
                        help="run the deep tasks (names starting deep_) instead of the short ones")
    parser.add_argument("names", nargs="*", help="proof files to run (stems), all when empty")
    arguments = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: missing tools: {' '.join(missing)}")
        print("formal: FAIL")
        return 1

    files = sorted(Path(arguments.dir).glob("*.sby"))
    if arguments.names:
        files = [path for path in files if path.stem in arguments.names]
        if len(files) != len(arguments.names):
            print("formal: a named proof has no .sby file")
            print("formal: FAIL")
            return 1
    if not files:
        print(f"formal: no .sby file in {arguments.dir}")
        print("formal: FAIL")
        return 1
    proofs = [proof for path in files for proof in read_tasks(path)
              if (proof["task"] or "").startswith("deep_") == arguments.deep]

    # A run stopped from outside takes its proofs with it
    def stop(signum, frame):
        for process in list(RUNNING):
            stop_tree(process.pid)
        print(f"formal: stopped by signal {signum}")
        print("formal: FAIL")
        os._exit(1)

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    work = Path(arguments.work)
    work.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("TMPDIR", "/tmp")
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = list(pool.map(lambda proof: run_one(proof, work, arguments.limit), proofs))

    failed = 0
    for proof, (name, verdict, seconds, log_path) in zip(proofs, results):
        print(f"{name:28s} {verdict:8s} {seconds:6.0f} s  {kind_text(proof)}")
        if proof["mode"] == "cover":
            steps = cover_steps(log_path)
            if steps:
                print("  reached: " + ", ".join(f"{cover} {step}" for cover, step in
                                                 sorted(steps.items(), key=lambda item: item[1])))
        if verdict != "PASS":
            failed += 1
            print(f"  log: {log_path}")
            for line in log_path.read_text(errors="replace").splitlines():
                if re.search(r"failed assertion|cover.*unreached|Unreached|ERROR|summary:", line):
                    print(f"  {line.strip()}")
    print(f"formal: {len(proofs) - failed} passed, {failed} failed in "
          f"{time.monotonic() - start:.0f} s")
    print("formal: PASS" if failed == 0 else "formal: FAIL")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
