#!/usr/bin/env python3
# ============================================================================
# mutant_eqy.py : Prove a surviving mutant equivalent to its unit with eqy
# ============================================================================

import argparse
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

# Read as black boxes on both sides: the macros, and the decoder, whose
# $onehot0 the Yosys front end does not take. The boxes are the same cells with
# the same inputs on both sides, so the proof of the rest still holds.
BOXES = ["fakeram7_2048x39", "fakeram7_256x256", "mhn_secded_dec"]

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------


def expand(filelist, root):
    """Files of a .f list in order, with nested -f lists opened."""
    files = []
    for raw in (root / filelist).read_text().splitlines():
        words = raw.split("//", 1)[0].split()
        if not words:
            continue
        if words[0] == "-f":
            files += expand(words[1], root)
        else:
            files.append(words[0])
    return files


def unit_sources(unit, root):
    return ["rtl/mhn_pkg.sv"] + expand("rtl/common.f", root) + \
        expand(f"rtl/{unit}/mhn_{unit}.f", root)


# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------


def write_config(folder, gold_root, gate_root, unit, depth):
    top = f"mhn_{unit}"
    gold_files = unit_sources(unit, gold_root)
    gate_files = unit_sources(unit, gate_root)

    def side(root, files):
        paths = " ".join(str((root / name).resolve()) for name in files)
        boxes = " ".join(f"--blackboxed-module {name}" for name in BOXES)
        lines = [f"read_slang {paths} --top {top} {boxes}", f"hierarchy -top {top}", "proc",
                 "flatten", f"prep -top {top}"]
        return "\n".join(lines)

    text = "\n".join([
        "[gold]",
        side(gold_root, gold_files),
        "",
        "[gate]",
        side(gate_root, gate_files),
        "",
        "[strategy sat]",
        "use sat",
        f"depth {depth}",
        "",
        "[strategy sby]",
        "use sby",
        f"depth {depth}",
        "engine smtbmc bitwuzla",
        "",
    ])
    config = folder / "proof.eqy"
    config.write_text(text)
    return config


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent with eqy.")
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--work", default="build/mutants/eqy")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    arguments = parser.parse_args()

    rows = [row for row in mutants.read_table(arguments.table) if row["id"] == arguments.id]
    if not rows:
        print(f"mutant_eqy: {arguments.id} is not in {arguments.table}")
        return 1
    row = rows[0]
    folder = Path(arguments.work) / row["id"]
    problem = mutants.prepare_copy(folder / "gate", row)
    if problem:
        print(f"mutant_eqy: {row['id']}: {problem}")
        return 1
    config = write_config(folder, Path("."), folder / "gate", row["unit"], arguments.depth)
    command = ["eqy", "-f", "-j", str(arguments.jobs), "-d", str(folder / "run"), str(config)]
    result = subprocess.run(command, capture_output=True, text=True)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    verdict = "PASS" if result.returncode == 0 else "FAIL"
    print(f"mutant_eqy: {row['id']} {verdict} (eqy exit {result.returncode}, log {folder}/eqy.log)")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
