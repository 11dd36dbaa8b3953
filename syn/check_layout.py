#!/usr/bin/env python3
# ============================================================================
# check_layout.py : Pass or fail of the layout reports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?)"
SIGNOFF_LINE = {
    "routed": re.compile(r"routed\s+(yes|no)"),
    "slack": re.compile(r"slack\s+(\S+)\s+(setup|hold)\s+" + NUMBER + r"\s+" + NUMBER),
    "port": re.compile(r"port\s+(\S+)\s+(setup|hold)\s+(inputs|outputs)\s+" + NUMBER
                       + r"\s+(\S+)\s+(\S+)"),
    "no path": re.compile(r"port\s+(\S+)\s+(setup|hold)\s+(inputs|outputs)\s+none"),
}
PORT_GROUPS = {
    "inputs": ("from inputs", "from an input"),
    "outputs": ("to outputs", "to an output"),
}

# Lines of a router DRC report: one header per violation, then its details
DRC_HEADER = re.compile(r"violation type:")
DRC_DETAIL = re.compile(r"(srcs:|bbox\s*=|congestion information:|comment:)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True)
    parser.add_argument("--corners", required=True, help="corner names, space separated")
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    reports = Path(args.reports)
    faults = []
    lines = []

    # Routing state and slack
    signoff = reports / "6_signoff.txt"
    routed = None
    slack = {}
    ports = {}
    if not signoff.is_file():
        faults.append(f"no report {signoff}")
    else:
        for number, raw in enumerate(signoff.read_text().splitlines(), 1):
            if not raw.strip():
                continue
            for kind, pattern in SIGNOFF_LINE.items():
                match = pattern.fullmatch(raw.strip())
                if match:
                    break
            else:
                faults.append(f"{signoff}:{number}: unparsed line '{raw.strip()}'")
                continue
            if kind == "routed":
                routed = match.group(1)
            elif kind == "slack":
                slack[(match.group(1), match.group(2))] = (float(match.group(3)), match.group(4))
            elif kind == "port":
                ports[match.group(1, 2, 3)] = (float(match.group(4)), match.group(5), match.group(6))
            else:
                ports[match.group(1, 2, 3)] = None

    if routed is None:
        faults.append("no routing state in the report")
    else:
        lines.append(f"{'every net routed':32s} {routed}")
        if routed != "yes":
            faults.append("unrouted nets")
    for corner in args.corners.split():
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                faults.append(f"no {check} slack at {corner}")
                continue
            worst, total = slack[(corner, check)]
            lines.append(f"{check + ' slack ' + corner + ' (ps)':32s} {worst:+.2f} (total {total})")
            if worst < 0:
                faults.append(f"{check} slack at {corner} is {worst:+.2f} ps")

    # Worst path from an input port and to an output port
    for corner in args.corners.split():
        for check in ("setup", "hold"):
            for group, (label, words) in PORT_GROUPS.items():
                key = (corner, check, group)
                if key not in ports:
                    faults.append(f"no {check} slack {words} at {corner}")
                    continue
                if ports[key] is None:
                    faults.append(f"no timed {check} path {words} at {corner}")
                    continue
                worst, start, end = ports[key]
                lines.append(f"{check + ' slack ' + label + ' ' + corner + ' (ps)':32s} {worst:+.2f}"
                             f" ({start} to {end})")
                if worst < 0:
                    faults.append(f"{check} slack {words} at {corner} is {worst:+.2f} ps")

    # Router DRC
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        faults.append(f"no report {drc}")
    else:
        violations = 0
        for number, raw in enumerate(drc.read_text().splitlines(), 1):
            text = raw.strip()
            if not text:
                continue
            if DRC_HEADER.match(text):
                violations += 1
            elif not DRC_DETAIL.match(text):
                faults.append(f"{drc}:{number}: unparsed line '{text}'")
        lines.append(f"{'router DRC violations':32s} {violations}")
        if violations:
            faults.append(f"{violations} router DRC violations")

    for fault in faults:
        lines.append(f"FAIL: {fault}")
    lines.append("layout check: " + ("FAIL" if faults else "PASS"))
    Path(args.summary).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
