#!/usr/bin/env python3
# ============================================================================
# report.py
# Synthesis, placement-stage timing and cells per unit
# ============================================================================

import re
import sys
from pathlib import Path

FLOP_LIMIT = {"small": 24000}
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")

FLOP_CELL = re.compile(r"^sg13g2_s?df")
MACRO_CELL = re.compile(r"^RM_IHPSG13_")
COUNT_LINE = re.compile(r"^\s*(\d+)\s+(-|[0-9.]+(?:[eE][-+]?\d+)?)?\s+(\S.*?)\s*$")
RULE_LINE = re.compile(r"^\s*[|+]")
TIMING_LINE = re.compile(
    r"^(\w+)\s+(setup|hold)\s+worst\s+(\S+)\s+tns\s+(\S+)\s+failing\s+(\d+)$")
UNIT_LINE = re.compile(r"^(\S+)\s+(\d+)\s+([0-9.]+)$")
PATH_LINE = re.compile(r"^(\S+)\s+(-?[0-9.]+)\s+(\d+)\s+(\d+)\s+(\S+) -> (\S+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


# ----------------------------------------------------------------------------
# Yosys cell statistics
# ----------------------------------------------------------------------------
def cell_stats(path, top):
    lines = read(path)
    header = f"=== {top} ==="
    if header not in (line.strip() for line in lines):
        raise ReportError(f"{path}: no section {header}")
    start = [line.strip() for line in lines].index(header) + 1

    cells = None
    types = {}
    for number, line in enumerate(lines[start:], start + 1):
        text = line.strip()
        if not text or RULE_LINE.match(line) or text.startswith("of which"):
            continue
        if text.startswith("=== "):
            break
        if text.startswith("Chip area"):
            break
        match = COUNT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{text}'")
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            cells = count
        elif cells is not None:
            if " " in name:
                raise ReportError(f"{path}:{number}: cannot parse '{text}'")
            types[name] = count

    if cells is None:
        raise ReportError(f"{path}: no cell count in {header}")
    if not types:
        raise ReportError(f"{path}: no cell types in {header}")
    flops = sum(n for name, n in types.items() if FLOP_CELL.match(name))
    macros = sum(n for name, n in types.items() if MACRO_CELL.match(name))
    return cells, flops, macros


# ----------------------------------------------------------------------------
# Slack summary
# ----------------------------------------------------------------------------
def slacks(path):
    lines = read(path)
    if not lines or lines[-1].strip() != "end":
        raise ReportError(f"{path}: incomplete")
    found = {}
    for number, line in enumerate(lines[1:-1], 2):
        match = TIMING_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        corner, check = match.group(1), match.group(2)
        try:
            found[(corner, check)] = (float(match.group(3)), float(match.group(4)),
                                      int(match.group(5)))
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in found:
                raise ReportError(f"{path}: no {check} line for the {corner} corner")
    return found


# ----------------------------------------------------------------------------
# Tables written by sta.tcl
# ----------------------------------------------------------------------------
def table(path, pattern):
    lines = read(path)
    if len(lines) < 2 or lines[-1].strip() != "end":
        raise ReportError(f"{path}: incomplete")
    rows = []
    for number, line in enumerate(lines[1:-1], 2):
        match = pattern.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        rows.append(match.groups())
    if not rows:
        raise ReportError(f"{path}: no rows")
    return rows


def units(path):
    found = {name: (int(cells), float(area))
             for name, cells, area in table(path, UNIT_LINE)}
    for total in ("standard", "macros"):
        if total not in found:
            raise ReportError(f"{path}: no {total} line")
    return found


def worst_paths(path):
    return [(unit, float(slack), int(failing), int(levels), start, end)
            for unit, slack, failing, levels, start, end in table(path, PATH_LINE)]


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report.py <synth folder> <build>")
    folder, build = Path(sys.argv[1]), sys.argv[2]
    top = f"gsf_top_{build}"
    reports = folder / "reports" / "ihp-sg13g2" / f"gsf_{build}" / "base"

    try:
        cells, flops, macros = cell_stats(reports / "synth_stat.txt", top)
        timing = slacks(reports / "gsf_timing.txt")
        placed = units(reports / "gsf_units.txt")
        paths = worst_paths(reports / "gsf_worst_paths.txt")
    except ReportError as error:
        sys.exit(f"report.py: {error}")

    standard_cells, standard_area = placed.pop("standard")
    macro_count, macro_area = placed.pop("macros")
    if macro_count != macros:
        sys.exit(f"report.py: {macro_count} macros placed, {macros} synthesized")

    lines = [
        f"{top}",
        f"  flop bits (Yosys)        {flops:10d}",
        f"  cells (Yosys)            {cells:10d}",
        f"  cells after placement    {standard_cells:10d}",
        f"  standard-cell area       {standard_area:12.1f} um2",
        f"  SRAM macros              {macro_count:10d}",
        f"  SRAM macro area          {macro_area:12.1f} um2",
        "",
        "  placement-stage timing",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst, tns, failing = timing[(corner, check)]
            lines.append(f"  {corner:4s} {check:5s}   worst {worst:9.3f} ns"
                         f"   tns {tns:11.3f} ns   failing endpoints {failing:6d}")

    lines += ["", f"  {'unit':14s} {'cells':>8s} {'area (um2)':>12s}"]
    for name, (count, area) in sorted(placed.items(), key=lambda item: -item[1][1]):
        lines.append(f"  {name:14s} {count:8d} {area:12.1f}")

    lines += ["", f"  {'unit':14s} {'slack (ns)':>10s} {'failing':>8s} {'levels':>6s}"
                  "  worst setup path, slow corner"]
    for name, slack, failing, levels, start, end in paths:
        lines.append(f"  {name:14s} {slack:10.3f} {failing:8d} {levels:6d}  {start} -> {end}")

    text = "\n".join(lines) + "\n"
    print(text, end="")
    (folder / "summary.txt").write_text(text)

    limit = FLOP_LIMIT.get(build)
    if limit is not None and flops > limit:
        sys.exit(f"report.py: {flops} flop bits, over the limit of {limit}")


if __name__ == "__main__":
    main()
