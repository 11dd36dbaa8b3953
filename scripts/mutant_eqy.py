#!/usr/bin/env python3
# ============================================================================
# mutant_eqy.py : Prove a surviving mutant equivalent to its unit with eqy
# ============================================================================

import argparse
import os
import re
import signal
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

# Read as black boxes on both sides: the macros, and the decoder, whose
# $onehot0 the Yosys front end does not take. The boxes are the same cells with
# the same inputs on both sides, so the proof of the rest still holds.
BOXES = [
    "fakeram7_256x256",
    "fakeram7_256x34",
    "fakeram7_128x64",
    "fakeregfile_32x46",
    "mhn_secded_dec",
]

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
    return ["rtl/mhn_pkg.sv", "rtl/mhn_flow_pkg.sv", "rtl/mhn_if_pkg.sv"] + \
        expand("rtl/common.f", root) + \
        expand(f"rtl/{unit}/mhn_{unit}.f", root)


# ----------------------------------------------------------------------------
# Masking wrapper
# ----------------------------------------------------------------------------


def port_header(path, module):
    """Import lines and ANSI port list of a module, as written."""
    text = Path(path).read_text()
    match = re.search(rf"^module\s+{module}\b(.*?)^\s*\(\s*$(.*?)^\s*\);", text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise SystemExit(f"mutant_eqy: no ANSI port list for {module} in {path}")
    imports = [line.strip() for line in match.group(1).splitlines() if line.strip()]
    return imports, match.group(2)


def port_type(ports, name):
    for raw in ports.splitlines():
        code = raw.split("//", 1)[0].strip().rstrip(",")
        found = re.match(rf"output\s+(.+?)\s+{name}$", code)
        if found:
            return found.group(1)
    raise SystemExit(f"mutant_eqy: no output port {name}")


def write_wrapper(path, source, module, masks):
    """Module <module>_masked: the unit with each payload zero while its valid is low."""
    imports, ports = port_header(source, module)
    overrides = ", ".join(f".{payload}(unit_{payload})" for payload, _ in masks)
    lines = [f"module {module}_masked"] + [f"  {line}" for line in imports] + ["("]
    lines += [ports.rstrip("\n"), ");", ""]
    for payload, _ in masks:
        lines.append(f"  {port_type(ports, payload)} unit_{payload};")
    lines += ["", f"  {module} u_unit (.*, {overrides});", ""]
    for payload, valid in masks:
        lines.append(f"  assign {payload} = {valid} ? unit_{payload} : '0;")
    lines += ["", "endmodule", ""]
    Path(path).write_text("\n".join(lines))


# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------


def write_config(folder, gold_root, gate_root, unit, depth, defines, masks, nomatch, amend):
    module = f"mhn_{unit}"
    top = f"{module}_masked" if masks else module
    defines_text = " ".join(f"-D {name}" for name in defines)

    def side(root, name):
        files = [str((root / path).resolve()) for path in unit_sources(unit, root)]
        if masks:
            wrapper = folder / f"{name}_{top}.sv"
            write_wrapper(wrapper, root / f"rtl/{unit}/{module}.sv", module, masks)
            files.append(str(wrapper.resolve()))
        boxes = " ".join(f"--blackboxed-module {box}" for box in BOXES)
        lines = [f"read_slang {defines_text} {' '.join(files)} --top {top} {boxes}",
                 f"hierarchy -top {top}", "proc", "flatten", f"prep -top {top}"]
        return "\n".join(lines)

    sections = ["[gold]", side(gold_root, "gold"), "", "[gate]", side(gate_root, "gate"), ""]
    if nomatch:
        sections.append("[match *]")
        for pattern in nomatch:
            sections += [f"gold-nomatch {pattern}", f"gate-nomatch {pattern}"]
        sections.append("")
    if amend:
        sections.append("[partition *]")
        sections += [f"amend {pattern}" for pattern in amend]
        sections.append("")
    sections += [
        "[strategy sat]",
        "use sat",
        f"depth {depth}",
        "",
        "[strategy sby]",
        "use sby",
        f"depth {depth}",
        "engine smtbmc bitwuzla",
        "",
    ]
    config = folder / "proof.eqy"
    config.write_text("\n".join(sections))
    return config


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
    """Kill eqy and everything it started; its make runs in a process group of its own."""
    for pid in [root] + descendants(root):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent with eqy.")
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--work", default="build/mutants/eqy")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--define", action="append", default=[],
                        help="macro for both sides, e.g. MHN_CFG_PROOF")
    parser.add_argument("--mask", action="append", default=[], metavar="PAYLOAD=VALID",
                        help="compare this output only while its valid is high")
    parser.add_argument("--nomatch", action="append", default=[],
                        help="net left out of the name matching on both sides")
    parser.add_argument("--amend", action="append", default=[],
                        help="partition amended with the partitions that drive it")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit in seconds")
    parser.add_argument("--unit", help="enclosing unit to compare, if not the row's own")
    arguments = parser.parse_args()
    masks = [tuple(text.split("=", 1)) for text in arguments.mask]
    if any(len(mask) != 2 for mask in masks):
        parser.error("--mask takes PAYLOAD=VALID")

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
    unit = arguments.unit or row["unit"]
    config = write_config(folder, Path("."), folder / "gate", unit, arguments.depth,
                          arguments.define, masks, arguments.nomatch, arguments.amend)
    command = ["eqy", "-f", "-j", str(arguments.jobs), "-d", str(folder / "run"), str(config)]
    with open(folder / "eqy.log", "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=arguments.timeout)
        except subprocess.TimeoutExpired:
            stop_tree(process.pid)
            process.wait()
            print(f"mutant_eqy: {row['id']} UNDECIDED (no result within {arguments.timeout} s, "
                  f"not a proof, log {folder}/eqy.log)")
            return 1
    verdict = "PASS" if process.returncode == 0 else "FAIL"
    print(f"mutant_eqy: {row['id']} {verdict} (eqy exit {process.returncode}, log {folder}/eqy.log)")
    return process.returncode


if __name__ == "__main__":
    sys.exit(main())
