#!/usr/bin/env python3
# ============================================================================
# run_mutants.py
# Applies each mutant to a copy and runs its test
# ============================================================================
"""For every row of dv/mutants/mutants.tsv, copies rtl/, dv/ and scripts/
into build/mutants/<id>/, replaces the row's old line with its new text,
and runs the named test there with the test runner. A mutant is killed when
the test fails; a build error is not a kill. A test column of eqy:<config>
names an eqy equivalence proof instead, run on the mutated copy, and one of
sh:<script> runs that script with the row's id as its argument, and the row
passes only when the proof passes. With --find, a row whose test
column is '-' is tried against each test of its unit until one kills it.
Without --find such a row is a survivor: it is reported, and it is listed
with the known issues, but it does not fail the run."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"

# Rows on a whole-design test hold one of the test runner's heavy-build places
HEAVY_ROWS = threading.Semaphore(run_tests.HEAVY_AT_ONCE)

# Unit test folder for each RTL file name prefix
UNIT_OF = [
    ("gsf_ibuf_arb", "ibuf_arb"), ("gsf_seg", "seg"), ("gsf_voq", "voq_mgr"),
    ("gsf_credit", "credit_tbl"), ("gsf_tx_sched", "tx_sched"), ("gsf_spray", "spray"),
    ("gsf_link", "link"), ("gsf_replay", "link"), ("gsf_ebuf_arb", "ebuf_arb"),
    ("gsf_reseq", "reseq"), ("gsf_reasm", "reasm"), ("gsf_esched", "egr_sched"),
    ("gsf_egr_sched", "egr_sched"), ("gsf_peer", "peer_ctl"), ("gsf_regs", "regs"),
]


def unit_tests(location):
    name = pathlib.Path(location.split(":")[0]).name
    for prefix, unit in UNIT_OF:
        if name.startswith(prefix):
            listing = ROOT / "dv" / "unit" / unit / "tests.list"
            return [line.split()[0] for line in listing.read_text().splitlines()
                    if line.strip() and not line.startswith("#")]
    return []


def prepare(row):
    ident, location, _, old, new = row[:5]
    path, number = location.split(":")
    copy = WORK / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / folder, copy / folder)
    target = copy / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # The line may have moved: take the one exact match of its text
        matches = [n for n, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return None, "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    return copy, None


def whole_design(test):
    for entry in run_tests.read_tests(f"^{re.escape(test)}$"):
        return run_tests.file_list_facts(entry["flist"])[0]
    return False


def run_test(copy, test):
    command = [sys.executable, str(copy / "scripts" / "run_tests.py"), "--filter",
               f"^{re.escape(test)}$"]
    environment = dict(os.environ, VERILATOR_RUNTIME=str(run_tests.RUNTIME))
    if whole_design(test):
        with HEAVY_ROWS:
            result = subprocess.run(command + ["--jobs", str(run_tests.HEAVY_SHARE)], cwd=copy,
                                    env=environment, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True)
    else:
        result = subprocess.run(command + ["--jobs", "2"], cwd=copy, env=environment,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    text = result.stdout
    if "build failed" in text:
        return "no build"
    if re.search(rf"^PASS\s+{re.escape(test)}\b", text, re.M):
        return "survived"
    # A run stopped by the wall clock decides nothing
    if re.search(rf"^FAIL\s+{re.escape(test)}\b.*wall-clock time-out", text, re.M):
        return "timed out"
    if re.search(rf"^FAIL\s+{re.escape(test)}\b", text, re.M):
        return "killed"
    return "no result"


def prove(row):
    config = row[5][len("eqy:"):]
    workdir = WORK / row[0] / "eqy"
    result = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(workdir), config], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (WORK / row[0] / "eqy.log").write_text(result.stdout)
    if result.returncode == 0 and (workdir / "PASS").exists():
        return "equivalent"
    return "not proved"


def prove_script(row):
    script = row[5][len("sh:"):]
    result = subprocess.run(["sh", script, row[0]], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (WORK / row[0] / "eqy.log").write_text(result.stdout)
    return "equivalent" if result.returncode == 0 else "not proved"


def evaluate(row, find):
    started = time.time()
    row, verdict, test = judge(row, find)
    return row, verdict, test, time.time() - started


def judge(row, find):
    copy, problem = prepare(row)
    if problem:
        return row, problem, row[5]
    if row[5].startswith("eqy:"):
        return row, prove(row), row[5]
    if row[5].startswith("sh:"):
        return row, prove_script(row), row[5]
    tests = [row[5]] if row[5] != "-" else (unit_tests(row[1]) if find else [])
    if not tests:
        return row, "survivor", "-"
    verdict = "survived"
    for test in tests:
        verdict = run_test(copy, test)
        if verdict != "survived":
            return row, verdict, test
    return row, verdict, row[5]


def cost_class(row):
    test = row[5]
    if test.startswith(("eqy:", "sh:")) or test == "-":
        return 2
    return 0 if whole_design(test) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--find", action="store_true",
                        help="try every test of the unit for rows without a test")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    options = parser.parse_args()

    header, *body = TABLE.read_text().splitlines()
    rows = [line.split("\t") for line in body if line]
    chosen = [row for row in rows if re.search(options.only, row[0])]
    failures = 0
    survivors = 0
    equivalent = 0
    started = time.time()
    # Longest rows first (whole-design tests, then unit tests, then proofs),
    # so that no long row starts last and sets the wall time alone
    order = sorted(chosen, key=cost_class)
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        done = dict((row[0], result) for row, result in
                    zip(order, pool.map(lambda row: evaluate(row, options.find), order)))
        for row in chosen:
            row, verdict, test, seconds = done[row[0]]
            print(f"{row[0]} {row[1]:40s} {verdict:10s} {seconds:6.1f}s {test}", flush=True)
            if verdict == "killed" and row[5] == "-":
                row[5] = test
            if verdict == "survivor":
                survivors += 1
            elif verdict == "equivalent":
                equivalent += 1
            elif verdict != "killed":
                failures += 1
    if options.find:
        TABLE.write_text(header + "\n" + "\n".join("\t".join(row) for row in rows) + "\n")
    killed = len(chosen) - failures - survivors - equivalent
    print(f"mutants: {len(chosen)} in the table, {killed} killed, {equivalent} proved equivalent, "
          f"{survivors} survivors without a killing test (known issues), {failures} not killed")
    print(f"wall time {time.time() - started:.1f}s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
