#!/usr/bin/env python3
"""Print one table of the routed units under a layout folder.

Usage: pnr_table.py PNR_DIR UNIT...

Exits 1 when a report or one of its sections is missing, when a line cannot be
read, or when a unit misses a target: negative setup or hold slack at either
corner, a router DRC violation, an unrouted net, or no proof of equivalence.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = (
    ["cells", "flops", "macros", "area_um2", "unrouted_nets"]
    + [f"setup_slack_{corner}" for corner in CORNERS]
    + [f"hold_slack_{corner}" for corner in CORNERS]
)
INTEGER_KEYS = {"cells", "flops", "macros", "unrouted_nets"}
EQUIVALENCE_RESULTS = {"equal", "different", "undecided", "refused"}

# lines of the router's DRC report
DRC_VIOLATION = re.compile(r"^\s*violation type:\s*\S.*$")
DRC_DETAIL = re.compile(r"^\s*(srcs:.*|bbox\s*=.*|comment:.*)$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SIGNOFF_KEYS:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        key, text = fields
        try:
            values[key] = int(text) if key in INTEGER_KEYS else float(text)
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_VIOLATION.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    if text not in EQUIVALENCE_RESULTS:
        raise ReportError(f"{path}: cannot read '{text}'")
    return text


def unit_row(folder, unit):
    reports = folder / unit / "flow" / "reports" / "asap7" / unit / "base"
    signoff = read_signoff(reports / "signoff.txt")
    drc = count_drc(reports / "5_route_drc.rpt")
    equivalence = read_equivalence(folder / unit / "eq" / "result.txt")
    misses = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if signoff[f"{check}_slack_{corner}"] < 0:
                misses.append(f"{check} {corner}")
    if drc:
        misses.append("drc")
    if signoff["unrouted_nets"]:
        misses.append("unrouted")
    if equivalence != "equal":
        misses.append("equivalence")
    return signoff, drc, equivalence, misses


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 1
    folder = Path(argv[1])
    header = ["unit", "cells", "flops", "macros", "area_um2"]
    for corner in CORNERS:
        header += [f"setup_{corner}", f"hold_{corner}"]
    header += ["drc", "unrouted", "equivalence", "status"]
    rows = [header]
    status = 0
    for unit in argv[2:]:
        try:
            signoff, drc, equivalence, misses = unit_row(folder, unit)
        except ReportError as error:
            print(f"pnr_table: {unit}: {error}", file=sys.stderr)
            rows.append([unit] + ["-"] * (len(header) - 2) + ["no report"])
            status = 1
            continue
        row = [unit, str(signoff["cells"]), str(signoff["flops"]), str(signoff["macros"]),
               f"{signoff['area_um2']:.1f}"]
        for corner in CORNERS:
            row += [f"{signoff[f'setup_slack_{corner}']:.1f}",
                    f"{signoff[f'hold_slack_{corner}']:.1f}"]
        row += [str(drc), str(signoff["unrouted_nets"]), equivalence,
                "met" if not misses else "missed: " + ", ".join(misses)]
        rows.append(row)
        if misses:
            status = 1
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) if 0 < column < len(header) - 2 else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))).rstrip())
    print("slack in ps at 2560 ps; setup and hold of each corner")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
