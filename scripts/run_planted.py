#!/usr/bin/env python3
# ============================================================================
# run_planted.py
# Deliberate test bugs against the slot accounting checker
# ============================================================================
"""Every row of dv/planted/planted.tsv is a deliberate test bug, not a
design change: its old line is replaced by the new text in a copy under
build/planted/<id>/, and the named test runs there. A row is caught only
when the test fails and its log holds the expected text, which names the
checker that must fire. A build error is not a catch."""

import argparse
import os
import pathlib
import re
import subprocess
import sys

import run_mutants

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "planted" / "planted.tsv"
run_mutants.WORK = ROOT / "build" / "planted"


def read_rows(pattern):
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            sys.exit(f"{TABLE}: cannot parse '{line}'")
        if pattern and not re.search(pattern, fields[0]):
            continue
        rows.append(fields)
    return rows


def judge(row, jobs):
    ident, location, old, new, test, expect = row
    copy, problem = run_mutants.prepare([ident, location, "planted", old, new])
    if problem:
        return problem
    environment = dict(os.environ)
    environment.setdefault("OPT_FAST", "-O0")
    result = subprocess.run(
        [sys.executable, str(copy / "scripts" / "run_tests.py"), "--filter",
         f"^{re.escape(test)}$", "--jobs", str(jobs)],
        cwd=copy, env=environment, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (run_mutants.WORK / ident / "run.log").write_text(result.stdout)
    if "build failed" in result.stdout:
        return "no build"
    if re.search(rf"^PASS\s+{re.escape(test)}\b", result.stdout, re.M):
        return "survived"
    log = copy / "build" / "test" / "logs" / f"{test}.log"
    if not log.exists():
        return "no result"
    return "caught" if re.search(expect, log.read_text()) else "failed elsewhere"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="", help="regular expression on row ids")
    options = parser.parse_args()

    rows = read_rows(options.only)
    if not rows:
        sys.exit("no rows")
    missed = 0
    for row in rows:
        verdict = judge(row, options.jobs)
        missed += verdict != "caught"
        print(f"{row[0]}  {row[4]:24s} {verdict}", flush=True)
    print(f"planted: {len(rows)} rows, {len(rows) - missed} caught")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
