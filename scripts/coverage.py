#!/usr/bin/env python3
# ============================================================================
# coverage.py
# Merges test coverage and checks it per build
# ============================================================================
"""Merges the coverage data that make test leaves in build/test/coverage
with verilator_coverage, one merged file per build, and reads it back.
Lines and branches are counted on the build's RTL files only, less the rows
of dv/coverage/exclusions.tsv. Every cover property under dv/checkers must
be hit by at least one test. A build goal or a cover point named in
dv/known_issues.list (as coverage:<build> or cover:<label>) is reported as a
known miss and does not fail the target. A listed failing test that leaves
no data is named and left out."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

import run_tests

ROOT = run_tests.ROOT
DATA = run_tests.COVERAGE_DIR
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
CHECKERS = ROOT / "dv" / "checkers"
BUILDS = ("small", "large")
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def build_of(test):
    """A test runs the large build when its file list is a large one."""
    return "large" if "_large" in pathlib.Path(test["flist"]).stem else "small"


def rtl_files(flist, seen=None):
    seen = set() if seen is None else seen
    for line in (ROOT / flist).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            rtl_files(line[3:].strip(), seen)
        elif line.endswith(".v"):
            seen.add(line)
    return seen


def read_exclusions():
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
            sys.exit(f"{EXCLUSIONS.relative_to(ROOT)}:{number}: cannot parse '{line}'")
        path, span, text, reason = fields
        first, _, last = span.partition("-")
        first, last = int(first), int(last or first)
        source = (ROOT / path).read_text().splitlines() if (ROOT / path).exists() else []
        if first > len(source) or source[first - 1].strip() != text.strip():
            sys.exit(f"{EXCLUSIONS.relative_to(ROOT)}:{number}: line {first} of {path} "
                     f"no longer reads '{text}'")
        rows.append({"path": path, "first": first, "last": last, "reason": reason,
                     "where": number})
    return rows


def read_points(path):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\002", 1) for item in key.split("\001") if "\002" in item)
        yield fields, int(count)


def span_lines(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            yield from range(int(first), int(last or first) + 1)


# ----------------------------------------------------------------------------
# One build
# ----------------------------------------------------------------------------
def measure(build, tests, exclusions):
    files = rtl_files(f"rtl/gsf_{build}.f")
    merged = OUT / f"{build}.dat"
    inputs = [str(DATA / f"{test['name']}.dat") for test in tests]
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(OUT / f"{build}.info"),
                    str(merged)], check=True)

    excluded = collections.defaultdict(set)
    for row in exclusions:
        if row["path"] in files:
            excluded[row["path"]].update(range(row["first"], row["last"] + 1))

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    reached = set()
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        page = fields.get("page", "")
        if path not in files:
            continue
        if page.startswith("v_line/"):
            for number in span_lines(fields.get("S", fields.get("l", ""))):
                if number not in excluded[path]:
                    lines[path][number] = lines[path].get(number, 0) or count
                elif count:
                    reached.add((path, number))
        elif page.startswith("v_branch/"):
            number = int(fields["l"])
            key = (number, fields.get("n"), fields.get("o"))
            if number not in excluded[path]:
                branches[path][key] = branches[path].get(key, 0) or count
            elif count:
                reached.add((path, number))
    return files, lines, branches, reached


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Cover points of the bound checkers
# ----------------------------------------------------------------------------
def declared_cover_points():
    points = {}
    for path in sorted(CHECKERS.glob("*.sv")):
        for label in COVER_LABEL.findall(path.read_text()):
            points[(str(path.relative_to(ROOT)), label)] = 0
    return points


def cover_hits(tests):
    hits = collections.defaultdict(list)
    for test in tests:
        for fields, count in read_points(DATA / f"{test['name']}.dat"):
            if fields.get("page", "").startswith("v_user/") and count:
                key = (fields.get("f", ""), fields.get("o", ""))
                if test["name"] not in hits[key]:
                    hits[key].append(test["name"])
    return hits


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    argparse.ArgumentParser(description=__doc__).parse_args()
    OUT.mkdir(parents=True, exist_ok=True)

    tests = [test for test in run_tests.read_tests("") if test["sim"] == "verilator"]

    # A listed failing test that stopped on a fatal error writes no data. It
    # is named and left out, and any other test without data fails the target.
    known = run_tests.read_known()
    aborted = [test["name"] for test in tests if test["name"] in known and
               not (DATA / f"{test['name']}.dat").exists()]
    for name in aborted:
        print(f"coverage: no data from {name}, a failing test listed in "
              f"dv/known_issues.list, left out")
    tests = [test for test in tests if test["name"] not in aborted]
    missing = [test["name"] for test in tests if not (DATA / f"{test['name']}.dat").exists()]
    if missing:
        print(f"coverage: no data for {len(missing)} tests (run make test first): "
              + ", ".join(missing[:8]) + (" ..." if len(missing) > 8 else ""))
        return 1

    newest = max(path.stat().st_mtime for path in (ROOT / "rtl").rglob("*") if path.is_file())
    stale = [test["name"] for test in tests
             if (DATA / f"{test['name']}.dat").stat().st_mtime < newest]
    if stale:
        print(f"coverage: data of {len(stale)} tests is older than the RTL (run make test "
              "again): " + ", ".join(stale[:8]) + (" ..." if len(stale) > 8 else ""))
        return 1

    exclusions = read_exclusions()
    known = run_tests.read_known()
    failures = []
    known_misses = []
    report = []
    for build in BUILDS:
        members = [test for test in tests if build_of(test) == build]
        files, lines, branches, reached = measure(build, members, exclusions)
        report.append(f"build {build}: {len(members)} tests")
        report.append(f"  {'file':44s} {'lines':>15s} {'branches':>15s}")
        total = [0, 0, 0, 0]
        for path in sorted(set(lines) | set(branches)):
            line_hit = sum(1 for count in lines[path].values() if count)
            branch_hit = sum(1 for count in branches[path].values() if count)
            counts = (line_hit, len(lines[path]), branch_hit, len(branches[path]))
            total = [a + b for a, b in zip(total, counts)]
            report.append(f"  {path:44s} {counts[0]:6d}/{counts[1]:<6d}{percent(*counts[:2]):6.1f}% "
                          f"{counts[2]:6d}/{counts[3]:<6d}{percent(*counts[2:]):6.1f}%")
        unseen = sorted(files - set(lines) - set(branches))
        if unseen:
            report.append("  without counted points: " + ", ".join(unseen))
        line_pct, branch_pct = percent(*total[:2]), percent(*total[2:])
        report.append(f"  {'total':44s} {total[0]:6d}/{total[1]:<6d}{line_pct:6.1f}% "
                      f"{total[2]:6d}/{total[3]:<6d}{branch_pct:6.1f}%")
        report.append("")
        goal_misses = []
        if line_pct < LINE_GOAL:
            goal_misses.append(f"{build} build: lines {line_pct:.1f}% below {LINE_GOAL:.0f}%")
        if branch_pct < BRANCH_GOAL:
            goal_misses.append(f"{build} build: branches {branch_pct:.1f}% below "
                               f"{BRANCH_GOAL:.0f}%")
        if f"coverage:{build}" in known:
            known_misses += goal_misses
        else:
            failures += goal_misses
        for path, number in sorted(reached):
            failures.append(f"{build} build: excluded line {path}:{number} was reached by a test")

    # Cover points over every test of both builds
    declared = declared_cover_points()
    hits = cover_hits(tests)
    report.append(f"cover points: {len(declared)} declared")
    for key in sorted(declared):
        names = hits.get(key, [])
        first = names[0] if names else "-"
        report.append(f"  {'HIT ' if names else 'MISS'} {key[1]:40s} {len(names):4d} tests  "
                      f"{first:32s} {key[0]}")
        if not names:
            miss = f"cover point {key[1]} ({key[0]}) not hit"
            if f"cover:{key[1]}" in known:
                known_misses.append(miss)
            else:
                failures.append(miss)
    for key in sorted(set(hits) - set(declared)):
        if key[0].startswith("dv/checkers/"):
            failures.append(f"cover point {key[1]} ({key[0]}) not found in the checker source")
    report.append("")

    report += [f"KNOWN {line}  [known issue]" for line in known_misses]
    report += [f"FAIL {line}" for line in failures] or ["coverage: PASS"]
    (OUT / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
