#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Layout figures per unit
# ============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
TIMING_LINE = re.compile(
    r"^(\w+)\s+(setup|hold)\s+worst\s+(\S+)\s+tns\s+(\S+)\s+failing\s+(\d+)$")
PATH_LINE = re.compile(
    r"^(\w+)\s+(setup|hold)\s+(any|cell)\s+(?:none\s+-\s+-|(\S+)\s+(\d+)\s+(\S+) -> (\S+))$")
KINDS = ("any", "cell")

# Flow metrics read per unit: log file, key, kind
METRICS = {
    "cells":  ("6_report.json",  "finish__design__instance__count__stdcell", int),
    "area":   ("6_report.json",  "finish__design__instance__area__stdcell", float),
    "macros": ("6_report.json",  "finish__design__instance__count__macros", int),
    "wire":   ("5_2_route.json", "detailedroute__route__wirelength", int),
    "drc":    ("5_2_route.json", "detailedroute__route__drc_errors", int),
}
UNROUTED_LINE = re.compile(r"^unrouted\s+(\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


# ----------------------------------------------------------------------------
# Flow metrics
# ----------------------------------------------------------------------------
def metrics(logs):
    files = {}
    found = {}
    for name, (file, key, kind) in METRICS.items():
        if file not in files:
            # The router writes its figures again after antenna repair, so
            # the last value of a repeated key is the final one
            try:
                files[file] = dict(json.loads(read(logs / file), object_pairs_hook=list))
            except json.JSONDecodeError as error:
                raise ReportError(f"{logs / file}: cannot parse ({error})")
        if key not in files[file]:
            raise ReportError(f"{logs / file}: no {key}")
        try:
            found[name] = kind(files[file][key])
        except (TypeError, ValueError):
            raise ReportError(f"{logs / file}: cannot parse {key}")
    return found


# ----------------------------------------------------------------------------
# Slack per corner, written by sta.tcl
# ----------------------------------------------------------------------------
def slacks(path):
    lines = read(path).splitlines()
    if len(lines) < 2 or lines[-1].strip() != "end":
        raise ReportError(f"{path}: incomplete")
    found = {}
    for number, line in enumerate(lines[1:-1], 2):
        match = TIMING_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        try:
            found[(match.group(1), match.group(2))] = float(match.group(3))
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in found:
                raise ReportError(f"{path}: no {check} line for the {corner} corner")
    return found


def worst_paths(path):
    lines = read(path).splitlines()
    if len(lines) < 2 or lines[-1].strip() != "end":
        raise ReportError(f"{path}: incomplete")
    found = {}
    for number, line in enumerate(lines[1:-1], 2):
        match = PATH_LINE.match(line.strip())
        try:
            if not match:
                raise ValueError
            corner, check, kind, slack, levels, start, end = match.groups()
            found[(corner, check, kind)] = None
            if slack is not None:
                found[(corner, check, kind)] = (float(slack), int(levels), start, end)
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
    for corner in CORNERS:
        for check in CHECKS:
            for kind in KINDS:
                if (corner, check, kind) not in found:
                    raise ReportError(f"{path}: no {kind} {check} path for the {corner} corner")
    return found


def unrouted(path):
    lines = read(path).splitlines()
    if len(lines) != 3 or lines[-1].strip() != "end":
        raise ReportError(f"{path}: incomplete")
    match = UNROUTED_LINE.match(lines[1].strip())
    if not match:
        raise ReportError(f"{path}:2: cannot parse '{lines[1].strip()}'")
    return int(match.group(1))


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py <pnr folder> <build>/<unit> ...")
    folder = Path(sys.argv[1])

    heading = (f"{'build':6s} {'unit':11s} {'cells':>7s} {'area (um2)':>11s} "
               f"{'macros':>6s} {'wire (um)':>10s} {'drc':>5s} {'unrouted':>8s}")
    for corner in CORNERS:
        for check in CHECKS:
            heading += f" {corner + ' ' + check:>10s}"
    lines = [heading]
    notes = []
    failed = []
    for run in sys.argv[2:]:
        build, _, unit = run.partition("/")
        base = Path("ihp-sg13g2") / f"gsf_{unit}_{build}" / "base"
        try:
            figures = metrics(folder / run / "logs" / base)
            timing = slacks(folder / run / "reports" / base / "gsf_timing.txt")
            figures["open"] = unrouted(folder / run / "reports" / base / "gsf_route.txt")
            paths = worst_paths(folder / run / "reports" / base / "gsf_worst_paths.txt")
        except ReportError as error:
            lines.append(f"{build:6s} {unit:11s} missing: {error}")
            failed.append(run)
            continue
        line = (f"{build:6s} {unit:11s} {figures['cells']:7d} {figures['area']:11.1f} "
                f"{figures['macros']:6d} {figures['wire']:10d} {figures['drc']:5d} "
                f"{figures['open']:8d}")
        for corner in CORNERS:
            for check in CHECKS:
                line += f" {timing[(corner, check)]:10.3f}"
        lines.append(line)

        # A path with no pin name at either end runs from port to port. The
        # worst path with a cell at one end is given beside it.
        for corner in CORNERS:
            for check in CHECKS:
                worst = paths[(corner, check, "any")]
                if worst is None or worst[0] >= 0.0:
                    continue
                slack, levels, start, end = worst
                note = f"{run} {corner} {check} {slack:.3f} ns, {levels} levels, {start} -> {end}"
                if "/" not in start and "/" not in end:
                    cell = paths[(corner, check, "cell")]
                    note += ", port to port"
                    if cell is None:
                        note += ", no path with a cell"
                    else:
                        note += (f"; with a cell {cell[0]:.3f} ns, {cell[1]} levels, "
                                 f"{cell[2]} -> {cell[3]}")
                notes.append(note)

        if (figures["drc"] or figures["open"]
                or min(timing.values()) < 0.0):
            failed.append(run)

    if notes:
        lines += ["", "worst failing paths"] + notes
    text = "\n".join(lines) + "\n"
    print(text, end="")
    (folder / "summary.txt").write_text(text)
    if failed:
        sys.exit(f"pnr_report.py: not clean: {' '.join(failed)}")


if __name__ == "__main__":
    main()
