#!/usr/bin/env python3
# ============================================================================
# mutant_sby.py : Prove a mutant equivalent with a SymbiYosys miter
# ============================================================================

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

# Miter of each proved row: unit, harness, defines, k-induction depth and engine
DIR_MITER = "formal/mutants/mhn_dir_miter.sv"
PROOFS = {
    "M015": {"unit": "dir", "harness": DIR_MITER, "defines": [],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M024": {"unit": "dir", "harness": DIR_MITER, "defines": [],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M025": {"unit": "snp", "harness": "formal/mutants/mhn_snp_miter.sv", "defines": [],
             "proof_build": False, "depth": 1, "engine": "smtbmc bitwuzla"},
    "M027": {"unit": "dir", "harness": DIR_MITER, "defines": [],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M034": {"unit": "binv", "harness": "formal/mutants/mhn_binv_miter.sv", "defines": [],
             "proof_build": False, "depth": 1, "engine": "smtbmc bitwuzla"},
    # The fault sets the clear request fields that the slots leave at zero.
    # The slots are proved equal in every other output, and the directory is
    # proved to answer a clear alike whatever those fields hold.
    "M035": {"parts": {
        "binv": {"unit": "binv", "harness": "formal/mutants/mhn_binv_miter.sv",
                 "defines": ["MHN_MITER_CLEAR_ASSIGNED"], "proof_build": False,
                 "depth": 1, "engine": "smtbmc bitwuzla"},
        "dir": {"unit": "dir", "harness": DIR_MITER, "defines": ["MHN_MITER_CLEAR_FREE"],
                "mutated": False, "depth": 1, "engine": "smtbmc bitwuzla"},
    }},
    "M038": {"unit": "dir", "harness": DIR_MITER, "defines": [],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M039": {"unit": "dir", "harness": DIR_MITER, "defines": ["MHN_MITER_SLOTS"],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M042": {"unit": "dat_lines", "harness": "formal/mutants/mhn_dat_lines_miter.sv",
             "defines": [], "proof_build": False, "depth": 1, "engine": "smtbmc bitwuzla"},
    "M051": {"unit": "dir", "harness": DIR_MITER, "defines": ["MHN_MITER_SLOT_DEFINED"],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M053": {"unit": "dir", "harness": DIR_MITER, "defines": [],
             "depth": 1, "engine": "smtbmc bitwuzla"},
    "M058": {"unit": "dat_amo", "harness": "formal/mutants/mhn_dat_amo_miter.sv",
             "defines": [], "proof_build": False, "depth": 1, "engine": "smtbmc bitwuzla"},
}

PACKAGES = ["rtl/mhn_pkg.sv", "rtl/mhn_flow_pkg.sv", "rtl/mhn_if_pkg.sv",
            "rtl/common/mhn_secded_pkg.sv", "rtl/dir/mhn_dir_pkg.sv"]

# Shared files and the files of each unit. The modules of the unit are
# renamed mhn_gate_* in the mutated copy so that both copies load.
UNITS = {
    "dir": {
        "common": ["rtl/common/mhn_sp_ram.sv", "rtl/common/mhn_secded_enc.sv",
                   "rtl/common/mhn_secded_dec.sv", "rtl/common/mhn_plru_tree.sv",
                   "rtl/common/mhn_fifo.sv"],
        "files": ["rtl/vic/mhn_vic.sv", "rtl/dir/mhn_dir_lookup.sv",
                  "rtl/dir/mhn_dir_update.sv", "rtl/dir/mhn_dir_retire.sv",
                  "rtl/dir/mhn_dir.sv"],
        "modules": ["vic", "dir", "dir_lookup", "dir_update", "dir_retire"],
    },
    "snp": {
        "common": ["rtl/common/mhn_rr_arb.sv"],
        "files": ["rtl/snp/mhn_snp_offer.sv", "rtl/snp/mhn_snp.sv"],
        "modules": ["snp", "snp_offer"],
    },
    "binv": {
        "common": ["rtl/common/mhn_rr_arb.sv"],
        "files": ["rtl/binv/mhn_binv.sv"],
        "modules": ["binv"],
    },
    "dat_lines": {
        "common": [],
        "files": ["rtl/dat/mhn_dat_lines.sv"],
        "modules": ["dat_lines"],
    },
    "dat_amo": {
        "common": ["rtl/amo/mhn_amo.sv"],
        "files": ["rtl/dat/mhn_dat_amo.sv"],
        "modules": ["dat_amo"],
    },
}

TOOLS = ["sby", "yosys", "yosys-smtbmc", "bitwuzla"]


def write_gate(folder, row, unit, mutated=True):
    """Mutated copy of the unit, or an unmutated one, modules renamed mhn_gate_*."""
    import mutants
    source = Path(".")
    if mutated:
        source = folder / "copy"
        problem = mutants.prepare_copy(source, row)
        if problem:
            return None, problem
        if row["file"] not in unit["files"]:
            return None, f"{row['file']} is not in the miter's unit"
        for path in PACKAGES + unit["common"]:
            if (source / path).read_text() != Path(path).read_text():
                return None, f"{path} differs in the mutated copy, the miter shares it"
    names = re.compile(r"\bmhn_(" + "|".join(unit["modules"]) + r")\b")
    files = []
    for path in unit["files"]:
        text = (source / path).read_text()
        target = folder / "gate" / Path(path).name.replace("mhn_", "mhn_gate_")
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(names.sub(lambda match: f"mhn_gate_{match.group(1)}", text))
        files.append(target)
    return files, None


def write_config(folder, proof, unit, gate_files):
    gold = [Path(path).resolve() for path in PACKAGES + unit["common"] + unit["files"]]
    harness = Path(proof["harness"]).resolve()
    sources = gold + [path.resolve() for path in gate_files] + [harness]
    build = ["MHN_CFG_PROOF"] if proof.get("proof_build", True) else []
    defines = " ".join(f"-D {name}" for name in build + ["SYNTHESIS"] + proof["defines"])
    top = harness.stem
    lines = [
        "[options]",
        f"mode {proof.get('mode', 'prove')}",
        f"depth {proof['depth']}",
        "",
        "[engines]",
        proof.get("engine", "smtbmc yices"),
        "",
        "[script]",
        f"read_slang {defines} {' '.join(path.name for path in sources)} --top {top}",
        f"prep -top {top}",
        "",
        "[files]",
    ] + [str(path) for path in sources] + [""]
    config = folder / "miter.sby"
    config.write_text("\n".join(lines))
    return config


def prove(row_id, miter, arguments, table):
    """Run every part of the miter of one row. True when each part passes."""
    if miter not in PROOFS:
        print(f"mutant_sby: {row_id} FAIL (no miter for this row)")
        return False
    rows = [row for row in table if row["id"] == row_id]
    if not rows:
        print(f"mutant_sby: {row_id} FAIL (not in {arguments.table})")
        return False

    folder = Path(arguments.work) / (arguments.name or row_id)
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    parts = PROOFS[miter].get("parts")
    if not parts:
        return prove_part(row_id, PROOFS[miter], folder, rows[0], arguments)

    # A row of several parts runs them all and passes only if each one does
    start = time.monotonic()
    failed = [name for name, proof in parts.items()
              if not prove_part(f"{row_id}/{name}", proof, folder / name, rows[0], arguments)]
    seconds = time.monotonic() - start
    print(f"mutant_sby: {row_id} {'FAIL' if failed else 'PASS'} "
          f"({len(parts) - len(failed)} of {len(parts)} parts passed, {seconds:.0f} s)")
    return not failed


def prove_part(label, proof, folder, row, arguments):
    """Build and run one miter. True when sby ends PASS."""
    from mutant_eqy import stop_tree

    folder.mkdir(parents=True, exist_ok=True)
    unit = UNITS[proof["unit"]]
    gate_files, problem = write_gate(folder, row, unit, proof.get("mutated", True))
    if problem:
        print(f"mutant_sby: {label} FAIL ({problem})")
        return False
    proof = dict(proof)
    if arguments.depth:
        proof["depth"] = arguments.depth
    if arguments.engine:
        proof["engine"] = arguments.engine
    if arguments.bmc:
        proof["mode"] = "bmc"
    config = write_config(folder, proof, unit, gate_files)

    start = time.monotonic()
    with open(folder / "sby.log", "w") as log:
        process = subprocess.Popen(["sby", "-f", "-d", str(folder / "run"), str(config)],
                                   stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=arguments.timeout)
        except subprocess.TimeoutExpired:
            stop_tree(process.pid)
            process.wait()
            print(f"mutant_sby: {label} UNDECIDED (no result within {arguments.timeout} s, "
                  f"not a proof, log {folder}/sby.log)")
            return False
    seconds = time.monotonic() - start
    status = folder / "run" / "status"
    verdict = status.read_text().split()[0] if status.is_file() else "ERROR"
    passed = process.returncode == 0 and verdict == "PASS"
    print(f"mutant_sby: {label} {'PASS' if passed else 'FAIL'} (sby {verdict}, "
          f"exit {process.returncode}, "
          f"{'proof' if proof.get('proof_build', True) else 'full'} build, "
          f"{'bounded' if arguments.bmc else 'k-induction'} depth {proof['depth']}, "
          f"{proof.get('engine', 'smtbmc yices')}, {seconds:.0f} s, log {folder}/sby.log)")
    return passed


def main():
    # The table reader is imported here, because mutants.py imports this file
    import mutants

    parser = argparse.ArgumentParser(description="Prove mutants equivalent with a miter.")
    parser.add_argument("ids", nargs="+", help="rows of the mutant table, or 'all'")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--work", default="build/mutants/sby")
    parser.add_argument("--name", help="run folder, if not the row's id")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit in seconds")
    parser.add_argument("--depth", type=int, help="k-induction depth, if not the row's own")
    parser.add_argument("--engine", help="sby engine line, if not the row's own")
    parser.add_argument("--like", help="use the miter of this row, to check that it fails on "
                        "a mutant that a test kills")
    parser.add_argument("--bmc", action="store_true",
                        help="bounded check from reset to --depth, to find a trace of a failure")
    arguments = parser.parse_args()
    ids = sorted(PROOFS) if arguments.ids == ["all"] else arguments.ids

    missing = [tool for tool in TOOLS if not shutil.which(tool)]
    if missing:
        print(f"mutant_sby: {' '.join(ids)} FAIL ({', '.join(missing)} not found)")
        return 1
    table = mutants.read_table(arguments.table)
    failed = [row_id for row_id in ids
              if not prove(row_id, arguments.like or row_id, arguments, table)]
    if len(ids) > 1:
        print(f"mutant_sby: {len(ids) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
