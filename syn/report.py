#!/usr/bin/env python3
# ============================================================================
# report.py
# Synthesis and pre-layout timing summary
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
        if not read(reports / "gsf_worst_paths.txt"):
            raise ReportError(f"{reports / 'gsf_worst_paths.txt'}: empty")
    except ReportError as error:
        sys.exit(f"report.py: {error}")

    lines = [
        f"{top}",
        f"  flop bits    {flops:8d}",
        f"  cells        {cells:8d}",
        f"  SRAM macros  {macros:8d}",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst, tns, failing = timing[(corner, check)]
            lines.append(f"  {corner:4s} {check:5s}   worst {worst:9.3f} ns"
                         f"   tns {tns:11.3f} ns   failing endpoints {failing:6d}")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    (folder / "summary.txt").write_text(text)

    limit = FLOP_LIMIT.get(build)
    if limit is not None and flops > limit:
        sys.exit(f"report.py: {flops} flop bits, over the limit of {limit}")


if __name__ == "__main__":
    main()
