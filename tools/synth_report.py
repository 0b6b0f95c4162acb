#!/usr/bin/env python3
"""Summary of a synthesis run: slack, cells, and the worst path of each unit."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RESULT_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?$")
ESTIMATE_LINE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
    r"the clock of ([0-9.]+) ps is (met with|missed by) (-?[0-9.]+) ps")
MODULE_LINE = re.compile(r"^=== (.+) ===$")
MODULE_CELLS = re.compile(r"^\s*(\d+)\s+([0-9.]+)\s+cells$")
MACRO_CELL = re.compile(r"^\s*(\d+)\s+[0-9.]+\s+(fakeram\S+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path} is missing or empty")
    return path.read_text()


def parse_results(text):
    values = {}
    for line in text.splitlines():
        for key in RESULT_KEYS:
            if line.startswith(key + " "):
                values[key] = line[len(key) + 1:].split()[0]
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"results: no {', '.join(missing)}")
    return values


def parse_estimate(text):
    match = ESTIMATE_LINE.search(text)
    if not match:
        raise ReportError("log: no FLOW-040 line with the estimated slack")
    slack = float(match.group(6))
    if match.group(5) == "missed by":
        slack = -abs(slack)
    return {"period": float(match.group(4)), "slack": slack}


def parse_cells(text):
    """Cells by module, summed over the variants of each kept module."""
    modules = {}
    macros = defaultdict(int)
    module = None
    in_module = False
    for line in text.splitlines():
        header = MODULE_LINE.match(line)
        if header:
            # the hierarchy section repeats the total of the whole design
            name = header.group(1)
            in_module = " " not in name
            module = base_module(name) if in_module else None
            continue
        count = MODULE_CELLS.match(line)
        if count and module:
            places, cells, area = modules.get(module, (0, 0, 0.0))
            modules[module] = (places + 1, cells + int(count.group(1)),
                               area + float(count.group(2)))
            module = None
        macro = MACRO_CELL.match(line)
        if macro and in_module:
            macros[macro.group(2)] += int(macro.group(1))
    if not modules:
        raise ReportError("cells: no module with a cell count")
    return modules, macros


def base_module(name):
    # kept modules are written in variants (name__hash, name$v1, name$1)
    return re.sub(r"(__[0-9a-f]+|\$v?\d+)$", "", name.lstrip("\\"))


def unit_of(point):
    """Unit of an endpoint or startpoint: its first u_ instance, and the next one."""
    if point is None:
        return "-", "-"
    name = point.split("$")[0]
    parts = [re.sub(r"\[\d+\]", "", part) for part in re.split(r"[./]", name)]
    instances = [part for part in parts[:-1] if part.startswith("u_")]
    if not instances:
        return ("port" if "/" not in point and "$" not in point else "top"), "-"
    return instances[0], (instances[1] if len(instances) > 1 else "-")


def parse_endpoints(text):
    endpoints = []
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"endpoints line {number} cannot be read: {line[:80]}")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    if not endpoints:
        raise ReportError("endpoints: no endpoint")
    return endpoints


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--paths", type=int, default=3, help="distinct registers shown per unit")
    args = parser.parse_args()

    try:
        results = parse_results(read(args.run_dir / "results.txt"))
        estimate = parse_estimate(read(args.run_dir / "synth.log"))
        modules, macros = parse_cells(read(args.run_dir / "cells.txt"))
        endpoints = parse_endpoints(read(args.run_dir / "endpoints.txt"))
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 2

    out = []
    out.append(f"clock period            {estimate['period']:.0f} ps")
    out.append(f"slack, layout estimate  {estimate['slack']:.1f} ps")
    out.append(f"WNS, before repair      {float(results['worst slack']):.1f} ps")
    out.append(f"TNS, before repair      {float(results['total negative slack']):.1f} ps")
    out.append(f"cells                   {results['cells']}")
    out.append(f"registers               {results['registers']}")
    out.append(f"area                    {float(results['area']):.1f} um2")
    for macro, count in sorted(macros.items()):
        out.append(f"macros {macro:<16} {count}")

    out.append("")
    out.append(f"{'module':<24} {'places':>6} {'cells':>9} {'area um2':>10}")
    for module, (places, cells, area) in sorted(modules.items(), key=lambda item: -item[1][1]):
        out.append(f"{module:<24} {places:>6} {cells:>9} {area:>10.1f}")

    by_unit = defaultdict(list)
    for endpoint, slack, start in endpoints:
        by_unit[unit_of(endpoint)[0]].append((slack, endpoint, start))
    out.append("")
    out.append(f"{'unit':<20} {'endpoints':>9} {'failing':>8} {'worst ps':>9}  worst paths (end <- start)")
    units = sorted(by_unit.items(), key=lambda item: min(item[1])[0])
    for unit, paths in units:
        paths.sort()
        failing = sum(1 for slack, _, _ in paths if slack < 0)
        out.append(f"{unit:<20} {len(paths):>9} {failing:>8} {paths[0][0]:>9.1f}")
        shown = set()
        for slack, endpoint, start in paths:
            register = re.sub(r"\[\d+\]|\$.*", "", endpoint)
            if register in shown:
                continue
            shown.add(register)
            if len(shown) > args.paths:
                break
            out.append(f"{'':<20} {'':>9} {'':>8} {slack:>9.1f}  {endpoint} <- {start or '-'}")

    # The next instance splits each unit into its parts (u_walk into the
    # scheduler, walker and AXI master, u_shootdown into engine, tree,
    # fabric port, registers and reset synchronizer).
    by_part = defaultdict(list)
    for endpoint, slack, _ in endpoints:
        unit, part = unit_of(endpoint)
        if unit.startswith("u_"):
            by_part[(unit, part)].append(slack)
    out.append("")
    out.append(f"{'unit':<20} {'part':<20} {'endpoints':>9} {'failing':>8} {'worst ps':>9}")
    for (unit, part), slacks in sorted(by_part.items(), key=lambda item: (item[0][0], min(item[1]))):
        failing = sum(1 for slack in slacks if slack < 0)
        out.append(f"{unit:<20} {part:<20} {len(slacks):>9} {failing:>8} {min(slacks):>9.1f}")

    text = "\n".join(out) + "\n"
    (args.run_dir / "summary.txt").write_text(text)
    print(text, end="")

    # Slacks before repair leave out the buffering that layout adds, so only
    # the layout estimate decides.
    if estimate["slack"] < 0:
        print("synth_report: the clock is missed by the layout estimate", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
