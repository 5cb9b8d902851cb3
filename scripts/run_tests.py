#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Builds and runs every registered simulation test
# ============================================================================
"""Reads every tests.list under dv/, builds each (simulator, top, file list)
once under build/test/, runs the tests in parallel and checks the final
TEST PASS / TEST FAIL line of each. Names in dv/known_issues.list are
expected to fail: they are reported but do not fail the run."""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl/include",
]
VERILATOR_RUN = ["+verilator+rand+reset+2", "+verilator+seed+1"]
ICARUS_FLAGS = ["-g2012", "-Irtl/include"]


def read_tests(pattern):
    tests = []
    for path in sorted((ROOT / "dv").rglob("tests.list")):
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4 or fields[1] not in ("verilator", "icarus"):
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            name, sim, top, flist = fields[:4]
            if pattern and not re.search(pattern, name):
                continue
            tests.append({"name": name, "sim": sim, "top": top,
                          "flist": flist, "args": fields[4:],
                          "where": f"{path.relative_to(ROOT)}:{number}"})
    return tests


def read_known():
    path = ROOT / "dv" / "known_issues.list"
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def build_key(test):
    text = f"{test['sim']}:{test['top']}:{test['flist']}"
    digest = hashlib.sha1(text.encode()).hexdigest()[:8]
    return f"{test['sim']}_{test['top']}_{digest}"


def build(key, test, jobs):
    out = BUILD / key
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    if test["sim"] == "verilator":
        cmd = ["verilator"] + VERILATOR_FLAGS + [
            "-f", test["flist"], "--top-module", test["top"],
            "-Mdir", str(out / "obj"), "-o", "sim", "-j", str(jobs)]
        exe = out / "obj" / "sim"
    else:
        cmd = ["iverilog"] + ICARUS_FLAGS + [
            "-f", test["flist"], "-s", test["top"], "-o", str(out / "sim.vvp")]
        exe = out / "sim.vvp"
    started = time.time()
    result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    log.write_text(" ".join(cmd) + "\n" + result.stdout)
    ok = result.returncode == 0 and exe.exists()
    return key, ok, exe, time.time() - started


def run(test, exe, timeout):
    out = BUILD / "logs"
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{test['name']}.log"
    if test["sim"] == "verilator":
        cmd = [str(exe)] + VERILATOR_RUN + test["args"]
    else:
        cmd = ["vvp", "-n", str(exe)] + test["args"]
    started = time.time()
    try:
        result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
        text = result.stdout
        status = None
    except subprocess.TimeoutExpired as expired:
        text = expired.stdout.decode() if expired.stdout else ""
        status = "FAIL (wall-clock time-out)"
    log.write_text(" ".join(cmd) + "\n" + text)
    if status is None:
        verdicts = re.findall(r"^TEST (PASS|FAIL)\b.*$", text, re.M)
        lines = re.findall(r"^TEST (?:PASS|FAIL)\b.*$", text, re.M)
        if len(verdicts) != 1:
            status = f"FAIL (found {len(verdicts)} verdict lines)"
        elif verdicts[0] == "PASS" and re.search(r"%Error|Assertion failed|ASSERT", text):
            status = "FAIL (assertion or error message after PASS)"
        elif verdicts[0] == "PASS":
            status = "PASS"
        else:
            status = "FAIL " + lines[0][len("TEST FAIL"):].strip()
    return test, status, time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per run")
    options = parser.parse_args()

    tests = read_tests(options.filter)
    known = read_known()
    if not tests:
        sys.exit("no tests found")

    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), test)
    # Most builds are small; the system testbenches are large and compile
    # many files, so every build may use all the jobs.
    per_build = options.jobs
    executables = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for key, ok, exe, seconds in pool.map(
                lambda item: build(item[0], item[1], per_build), builds.items()):
            executables[key] = exe if ok else None
            print(f"build {key:50s} {'ok' if ok else 'FAILED'} {seconds:6.1f}s", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = []
        for test in tests:
            exe = executables[build_key(test)]
            if exe is None:
                results.append((test, "FAIL (build failed)", 0.0))
                continue
            futures.append(pool.submit(run, test, exe, options.timeout))
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    unexpected = 0
    summary = []
    for test, status, seconds in sorted(results, key=lambda item: item[0]["name"]):
        passed = status == "PASS"
        if test["name"] in known:
            label = "XPASS" if passed else "XFAIL"
        else:
            label = "PASS" if passed else "FAIL"
            unexpected += not passed
        line = f"{label:5s} {test['name']:40s} {test['sim']:9s} {seconds:7.1f}s"
        if not passed:
            line += f"  {status}"
        if test["name"] in known:
            line += f"  [known issue: {known[test['name']]}]"
        summary.append(line)
        print(line)
    counts = {label: sum(1 for line in summary if line.startswith(label))
              for label in ("PASS", "FAIL", "XFAIL", "XPASS")}
    total = ", ".join(f"{count} {label}" for label, count in counts.items())
    print(f"tests: {len(results)} run, {total}")
    (BUILD / "summary.txt").write_text("\n".join(summary) + f"\n{total}\n")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
