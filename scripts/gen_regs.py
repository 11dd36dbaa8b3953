#!/usr/bin/env python3
# ============================================================================
# gen_regs.py : Register table, C header and register package
# ============================================================================

import argparse
import sys
from pathlib import Path

HEADER_PATH = Path("sw/mhn_regs.h")
PACKAGE_PATH = Path("rtl/csr/mhn_csr_regs_pkg.sv")
GENERATOR = "scripts/gen_regs.py"

# ----------------------------------------------------------------------------
# Register table
# ----------------------------------------------------------------------------

# Access kinds: RO, RW, W1C, WO (reads 0), CLR (read-only, any write clears)
# and CNT (counter, any write clears). A reset of None follows the straps.
# Fields are (name, lsb, width). A field group name other than the register
# name is shared by the registers that list it.

IRQ_FIELDS = [
    ("REQ_ERR", 0, 1),
    ("UNEXP", 1, 1),
    ("MEM_WERR", 2, 1),
    ("ECC_UNCORR", 3, 1),
    ("RETIRE_OVF", 4, 1),
    ("PURGE_REFUSED", 5, 1),
]

RETIRE_FIELDS = [
    ("WAY", 0, 4),
    ("SET", 16, 11),
    ("VALID", 31, 1),
]

NUM_RETIRE = 8

REGISTERS = [
    # name              offset  access  reset        group          fields
    ("ID",              0x000, "RO",  0x4D484E11, None,
     [("MINOR", 0, 4), ("MAJOR", 4, 4), ("NAME", 8, 24)]),
    ("STRAPS",          0x004, "RO",  None,       None,         [("SLICE", 0, 5), ("NODE_ID", 8, 7)]),
    ("CTRL",            0x008, "RW",  0x00000001, None,
     [("VIC_EN", 0, 1), ("PURGE_START", 1, 1), ("STASH_EN", 2, 1)]),
    ("STATUS",          0x00C, "RO",  0x00000000, None,
     [("SCRUB_DONE", 0, 1), ("PURGE_BUSY", 1, 1), ("PURGE_DONE", 2, 1)]),
    ("IRQ_STATUS",      0x010, "W1C", 0x00000000, "IRQ",        IRQ_FIELDS),
    ("IRQ_ENABLE",      0x014, "RW",  0x00000000, "IRQ",        IRQ_FIELDS),
    ("OFFLINE_LO",      0x018, "RW",  0x00000000, None,         []),
    ("OFFLINE_HI",      0x01C, "RW",  0x00000000, None,         []),
    ("PURGE_TARGET",    0x020, "RW",  0x00000000, None,         [("CORE", 0, 6)]),
    ("REQERR_SEEN",     0x030, "W1C", 0x00000000, None,         [("KINDS", 0, 7)]),
    ("REQERR_INFO",     0x034, "RO",  0x00000000, None,
     [("KIND", 0, 3), ("SOURCE", 8, 7), ("OPCODE", 16, 5), ("VALID", 31, 1)]),
    ("REQERR_ADDR_LO",  0x038, "RO",  0x00000000, None,         []),
    ("REQERR_ADDR_HI",  0x03C, "RO",  0x00000000, None,         [("ADDR", 0, 16)]),
    ("UNEXP_INFO",      0x040, "RO",  0x00000000, None,
     [("SOURCE", 8, 7), ("TXN_ID", 16, 8), ("OPCODE", 24, 4), ("IS_DAT", 30, 1), ("VALID", 31, 1)]),
    ("UNEXP_COUNT",     0x044, "CLR", 0x00000000, None,         []),
    ("WERR_ADDR_LO",    0x048, "RO",  0x00000000, None,         []),
    ("WERR_ADDR_HI",    0x04C, "RO",  0x00000000, None,
     [("ADDR", 0, 16), ("BRESP", 16, 2), ("VALID", 31, 1)]),
    ("ECC_LOG",         0x050, "RO",  0x00000000, None,         RETIRE_FIELDS),
    ("RETIRE_FREE",     0x054, "WO",  0x00000000, None,         [("ENTRIES", 0, NUM_RETIRE)]),
    ("CNT_REQ",         0x060, "CNT", 0x00000000, None,         []),
    ("CNT_RETRY",       0x064, "CNT", 0x00000000, None,         []),
    ("CNT_BINV_OVF",    0x068, "CNT", 0x00000000, None,         []),
    ("CNT_BINV_OTHER",  0x06C, "CNT", 0x00000000, None,         []),
    ("CNT_VIC_HIT",     0x070, "CNT", 0x00000000, None,         []),
    ("TRK_HWM",         0x074, "CLR", 0x00000000, None,         [("PEAK", 0, 7)]),
] + [
    (f"RETIRE{index}", 0x080 + 4 * index, "RO", 0x00000000, "RETIRE", RETIRE_FIELDS)
    for index in range(NUM_RETIRE)
] + [
    ("CNT_STASH_OFFER",   0x0A0, "CNT", 0x00000000, None,       []),
    ("CNT_STASH_ACCEPT",  0x0A4, "CNT", 0x00000000, None,       []),
    ("CNT_STASH_DECLINE", 0x0A8, "CNT", 0x00000000, None,       []),
]

# Field-check kinds, the bit of each in REQERR_SEEN and its code in REQERR_INFO
REQERR_KINDS = [
    ("OPCODE", 0),
    ("CLASS", 1),
    ("SOURCE", 2),
    ("ADDRESS", 3),
    ("ATOMIC", 4),
    ("CREDIT", 5),
    ("OFFLINE", 6),
]

ACCESS_CODES = {"RO": 0, "RW": 1, "W1C": 2, "WO": 3, "CLR": 4, "CNT": 5}


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------


def check_table():
    problems = []
    offsets = set()
    for name, offset, access, reset, _group, fields in REGISTERS:
        if offset % 4 or offset >= 0x1000:
            problems.append(f"{name}: offset 0x{offset:03X} is not a word of the 12-bit space")
        if offset in offsets:
            problems.append(f"{name}: offset 0x{offset:03X} is used twice")
        offsets.add(offset)
        if access not in ACCESS_CODES:
            problems.append(f"{name}: unknown access {access}")
        used = 0
        for field, lsb, width in fields:
            mask = ((1 << width) - 1) << lsb
            if lsb + width > 32 or used & mask:
                problems.append(f"{name}.{field}: bits overlap or leave the word")
            used |= mask
        if reset is not None and fields and reset & ~used:
            problems.append(f"{name}: reset sets a bit outside its fields")
    return problems


# ----------------------------------------------------------------------------
# C header
# ----------------------------------------------------------------------------


def c_rule(text):
    return f"/* {text:<74} */"


def c_title(text):
    return [c_rule("-" * 74), c_rule(text), c_rule("-" * 74), ""]


def c_define(name, value):
    return f"#define {name:<34} {value}"


def field_mask(lsb, width):
    return ((1 << width) - 1) << lsb


def render_header():
    lines = [
        c_rule("=" * 74),
        c_rule("mhn_regs.h : Register offsets, fields and reset values"),
        c_rule("=" * 74),
        "",
        f"/* Generated by {GENERATOR} from its register table. Do not edit. */",
        "",
        "#ifndef MHN_REGS_H",
        "#define MHN_REGS_H",
        "",
    ]

    lines += c_title("Offsets (bytes, 32-bit registers)")
    for name, offset, *_rest in REGISTERS:
        lines.append(c_define(f"MHN_{name}_OFFSET", f"0x{offset:03X}u"))
    lines.append(c_define("MHN_RETIRE_OFFSET(index)", "(0x080u + 4u * (index))"))
    lines.append(c_define("MHN_NUM_RETIRE", f"{NUM_RETIRE}u"))
    lines.append("")

    lines += c_title("Reset values")
    lines.append("/* STRAPS resets to the strap pins and has no fixed value */")
    for name, _offset, _access, reset, *_rest in REGISTERS:
        if reset is not None:
            lines.append(c_define(f"MHN_{name}_RESET", f"0x{reset:08X}u"))
    lines.append("")

    lines += c_title("Access kinds")
    for kind, code in ACCESS_CODES.items():
        lines.append(c_define(f"MHN_ACCESS_{kind}", f"{code}u"))
    for name, _offset, access, *_rest in REGISTERS:
        lines.append(c_define(f"MHN_{name}_ACCESS", f"MHN_ACCESS_{access}"))
    lines.append("")

    lines += c_title("Fields")
    groups_done = set()
    for name, _offset, _access, _reset, group, fields in REGISTERS:
        prefix = group or name
        if not fields or prefix in groups_done:
            continue
        groups_done.add(prefix)
        for field, lsb, width in fields:
            lines.append(c_define(f"MHN_{prefix}_{field}_SHIFT", f"{lsb}u"))
            lines.append(c_define(f"MHN_{prefix}_{field}_MASK", f"0x{field_mask(lsb, width):08X}u"))
        lines.append("")

    lines += c_title("Field-check kinds (REQERR_SEEN bit and REQERR_INFO code)")
    for kind, code in REQERR_KINDS:
        lines.append(c_define(f"MHN_REQERR_KIND_{kind}", f"{code}u"))
    lines.append("")

    lines.append("#endif /* MHN_REGS_H */")
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# SystemVerilog package
# ----------------------------------------------------------------------------


def sv_rule(text):
    return f"// {text}"


def render_package():
    lines = [
        sv_rule("=" * 76),
        sv_rule("mhn_csr_regs_pkg.sv : Register offsets, fields and reset values"),
        sv_rule("=" * 76),
        "",
        f"// Generated by {GENERATOR} from its register table. Do not edit.",
        "",
        "package mhn_csr_regs_pkg;",
        "",
        "  // The registers read only some of these constants, the testbench the rest",
        "  /* verilator lint_off UNUSEDPARAM */",
        "",
        "  localparam int REG_ADDR_W = 12;",
        "  localparam int REG_WORD_W = REG_ADDR_W - 2;",
        f"  localparam int NUM_RETIRE_REGS = {NUM_RETIRE};",
        "",
        "  // Word addresses",
        "  typedef enum logic [REG_WORD_W-1:0] {",
    ]
    width = max(len(name) for name, *_rest in REGISTERS) + 4
    entries = [
        f"    {('REG_' + name):<{width}} = REG_WORD_W'('h{offset:03X} >> 2)"
        for name, offset, *_rest in REGISTERS
    ]
    lines.append(",\n".join(entries))
    lines += ["  } reg_e;", "", "  // Reset values of the registers with a fixed reset"]
    for name, _offset, _access, reset, *_rest in REGISTERS:
        if reset is not None:
            lines.append(f"  localparam logic [31:0] {(name + '_RESET'):<{width + 2}} = 32'h{reset:08X};")
    lines += ["", "  // Fields: least significant bit and width"]
    groups_done = set()
    for name, _offset, _access, _reset, group, fields in REGISTERS:
        prefix = group or name
        if not fields or prefix in groups_done:
            continue
        groups_done.add(prefix)
        for field, lsb, field_width in fields:
            base = f"{prefix}_{field}"
            lines.append(f"  localparam int {(base + '_LSB'):<{width + 10}} = {lsb};")
            lines.append(f"  localparam int {(base + '_W'):<{width + 10}} = {field_width};")
    lines += ["", "  /* verilator lint_on UNUSEDPARAM */", "", "endpackage"]
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="Write or check the register header and package")
    parser.add_argument("--check", action="store_true",
                        help="fail when a committed file differs from the table")
    args = parser.parse_args()

    problems = check_table()
    if problems:
        for problem in problems:
            print(f"gen_regs: {problem}", file=sys.stderr)
        return 1

    outputs = {HEADER_PATH: render_header(), PACKAGE_PATH: render_package()}
    status = 0
    for path, text in outputs.items():
        if args.check:
            if not path.is_file() or path.read_text() != text:
                print(f"gen_regs: {path} is out of date", file=sys.stderr)
                status = 1
        else:
            path.write_text(text)
    if status == 0:
        print("gen_regs: " + ("up to date" if args.check else "written"))
    return status


if __name__ == "__main__":
    sys.exit(main())
