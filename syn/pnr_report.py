#!/usr/bin/env python3
"""Sign-off figures of each laid-out unit: routed nets, DRC, slack per corner, cells,
area and the result of the equivalence check."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK = re.compile(r"^slack (\S+) (setup|hold) (-?[0-9.]+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
WIRING = re.compile(r"^wiring faults (\d+)$")
DRC = re.compile(r"^drc violations (\d+)$")
CELLS = re.compile(r"^cells (\d+) macros (\d+) area ([0-9.]+)$")
SKIPPED = re.compile(r"^unrouted net \S+$")


class ReportError(Exception):
    pass


def read_signoff(reports):
    path = Path(reports) / "6_signoff.rpt"
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path} is missing or empty")
    figures = {"slack": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or SKIPPED.match(line):
            continue
        if match := SLACK.match(line):
            figures["slack"][(match.group(1), match.group(2))] = float(match.group(3))
        elif match := NETS.match(line):
            figures["nets"], figures["unrouted"] = int(match.group(1)), int(match.group(2))
        elif match := WIRING.match(line):
            figures["wiring"] = int(match.group(1))
        elif match := DRC.match(line):
            figures["drc"] = int(match.group(1))
        elif match := CELLS.match(line):
            figures["cells"], figures["macros"] = int(match.group(1)), int(match.group(2))
            figures["area"] = float(match.group(3))
        else:
            raise ReportError(f"{path} line {number} cannot be read: {line[:80]}")
    missing = [key for key in ("nets", "wiring", "drc", "cells") if key not in figures]
    missing += [f"{check} slack at {corner}" for corner in CORNERS for check in CHECKS
                if (corner, check) not in figures["slack"]]
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)}")
    return figures


def faults(figures):
    found = []
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} nets unrouted")
    if figures["wiring"]:
        found.append(f"{figures['wiring']} wiring faults")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    for (corner, check), slack in sorted(figures["slack"].items()):
        if slack < 0:
            found.append(f"{check} slack {slack:.1f} ps at {corner}")
    return found


def read_equivalence(unit_dir):
    path = Path(unit_dir) / "equiv.status"
    if not path.is_file():
        raise ReportError(f"{path} is missing, so the equivalence check did not run")
    text = path.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"{path} cannot be read: {text[:40]}")
    return {0: "equal", 1: "not equal"}.get(int(text), f"no answer (exit {text})")


def describe(name, figures):
    slack = figures["slack"]
    return (f"{name:<12} nets {figures['nets']:>7} unrouted {figures['unrouted']:>3} "
            f"wiring {figures['wiring']:>3} drc {figures['drc']:>3}  "
            + "  ".join(f"{corner} setup {slack[(corner, 'setup')]:>7.1f} hold "
                        f"{slack[(corner, 'hold')]:>6.1f}" for corner in CORNERS)
            + f"  cells {figures['cells']:>7} macros {figures['macros']:>2} "
              f"area {figures['area']:>9.1f} um2  equivalence {figures['equivalence']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", help="layout folder that holds one folder per unit")
    parser.add_argument("--unit", action="append", required=True,
                        help="unit to report, once for each (core_tlb, slice, ...)")
    parser.add_argument("--summary", action="store_true", help="one line per unit")
    args = parser.parse_args()

    # Every unit named must have its report, so a unit that never ran fails.
    status = 0
    for unit in args.unit:
        unit_dir = Path(args.pnr_dir) / unit
        reports = unit_dir / "flow" / "reports" / "asap7" / f"gdt_layout_{unit}" / "base"
        try:
            figures = read_signoff(reports)
            figures["equivalence"] = read_equivalence(unit_dir)
        except ReportError as error:
            print(f"{unit:<12} FAIL: {error}")
            status = 2
            continue
        print(describe(unit, figures))
        found = faults(figures)
        if figures["equivalence"] != "equal":
            found.append(f"equivalence {figures['equivalence']}")
        if found:
            print(f"{'':<12} FAIL: {'; '.join(found)}")
            status = max(status, 1)
        elif not args.summary:
            print(f"{'':<12} pass")
    return status


if __name__ == "__main__":
    sys.exit(main())
