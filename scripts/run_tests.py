#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Builds and runs every registered simulation test
# ============================================================================
"""Reads every tests.list under dv/, builds each (simulator, top, file list)
once under build/test/, runs the tests in parallel and checks the final
TEST PASS / TEST FAIL line of each and every TARGET line. Names in
dv/known_issues.list are expected to fail: they are reported but do not fail
the run."""

import argparse
import hashlib
import heapq
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"

# OPT_SLOW only covers the code that runs once at start-up, so building it
# unoptimized shortens the C++ compile without touching the simulation.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl/include",
    "-MAKEFLAGS", "OPT_SLOW=-O0",
]
VERILATOR_RUN = ["+verilator+rand+reset+2", "+verilator+seed+1"]
ICARUS_FLAGS = ["-g2012", "-Irtl/include"]
TARGET_LINE = re.compile(
    r"^TARGET (\S+) measured=(-?[0-9.]+) target=(-?[0-9.]+) (PASS|MISS)$")

# Relative run cost per cycle and node, for ordering only
ICARUS_SLOWDOWN = 40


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


def file_list_facts(flist):
    """Whole-design builds are the heavy ones; the node count scales run time."""
    text = (ROOT / flist).read_text() if (ROOT / flist).exists() else ""
    heavy = re.search(r"^-f\s+rtl/", text, re.M) is not None
    nodes = re.search(r"GSF_TB_NODES=(\d+)", text)
    return heavy, int(nodes.group(1)) if nodes else 1


def run_cost(test):
    heavy, nodes = file_list_facts(test["flist"])
    cycles = 20000
    for arg in test["args"]:
        match = re.match(r"\+max_cycles=(\d+)", arg)
        if match:
            cycles = int(match.group(1))
    cost = cycles * nodes * (3 if "+test=random" in test["args"] else 1)
    if test["sim"] == "icarus":
        cost *= ICARUS_SLOWDOWN
    return cost if heavy else cost // 100


def build(key, test, jobs):
    out = BUILD / key
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    if test["sim"] == "verilator":
        # OPT_FAST from the environment (make test OPT_FAST=-O0) trades run
        # speed for a shorter C++ compile
        extra = ["-MAKEFLAGS", f"OPT_FAST={os.environ['OPT_FAST']}"] \
            if os.environ.get("OPT_FAST") else []
        cmd = ["verilator"] + VERILATOR_FLAGS + extra + [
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
        targets = re.findall(r"^TARGET\b.*$", text, re.M)
        bad_targets = [line for line in targets if not TARGET_LINE.match(line)]
        missed = [line for line in targets if line.endswith(" MISS")]
        if len(verdicts) != 1:
            status = f"FAIL (found {len(verdicts)} verdict lines)"
        elif bad_targets:
            status = f"FAIL (unparsed target line '{bad_targets[0]}')"
        elif verdicts[0] == "PASS" and missed:
            status = f"FAIL (target missed after PASS: {missed[0]})"
        elif verdicts[0] == "PASS" and re.search(r"%Error|Assertion failed|ASSERT", text):
            status = "FAIL (assertion or error message after PASS)"
        elif verdicts[0] == "PASS":
            status = "PASS"
        else:
            status = "FAIL " + lines[0][len("TEST FAIL"):].strip()
    else:
        targets = []
    return test, status, time.time() - started, targets


class Scheduler:
    """Runs actions on a pool of job tokens, strictly by priority. A test is
    ready once its build is done. Whole-design tests come ahead of the unit
    builds, so the long runs start as early as they can, and the costliest
    ready test goes first."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.free = tokens
        self.ready = []
        self.running = 0
        self.order = 0
        self.lock = threading.Condition()

    def submit(self, priority, need, action):
        with self.lock:
            self.order += 1
            heapq.heappush(self.ready, (priority, self.order, min(need, self.tokens), action))
            self.lock.notify_all()

    def worker(self):
        while True:
            with self.lock:
                while True:
                    if not self.ready and self.running == 0:
                        self.lock.notify_all()
                        return
                    if self.ready and self.ready[0][2] <= self.free:
                        _, _, need, action = heapq.heappop(self.ready)
                        self.free -= need
                        self.running += 1
                        break
                    self.lock.wait()
            try:
                action()
            finally:
                with self.lock:
                    self.free += need
                    self.running -= 1
                    self.lock.notify_all()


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
    tests_of = {}
    for test in tests:
        key = build_key(test)
        builds.setdefault(key, test)
        tests_of.setdefault(key, []).append(test)

    # Verilation is mostly serial, so the heavy builds run four at a time
    # and share the tokens for their split C++ compile
    heavy = [key for key, test in builds.items()
             if test["sim"] == "verilator" and file_list_facts(test["flist"])[0]]
    per_heavy = max(1, options.jobs // 4)

    scheduler = Scheduler(options.jobs)
    results = []
    lock = threading.Lock()

    def start_tests(key, exe):
        for test in tests_of[key]:
            if exe is None:
                with lock:
                    results.append((test, "FAIL (build failed)", 0.0, []))
                continue
            rank = 2 if file_list_facts(test["flist"])[0] else 4
            scheduler.submit((0, rank, -run_cost(test)), 1,
                             lambda test=test: record(run(test, exe, options.timeout)))

    def record(result):
        with lock:
            results.append(result)

    def start_build(key, test, threads):
        try:
            key, ok, exe, seconds = build(key, test, threads)
        except OSError as error:
            print(f"build {key}: {error}", flush=True)
            ok, exe, seconds = False, None, 0.0
        print(f"build {key:50s} {'ok' if ok else 'FAILED'} {seconds:6.1f}s", flush=True)
        start_tests(key, exe if ok else None)

    # Icarus builds take seconds, then the heavy builds, then the unit builds
    for key, test in builds.items():
        threads = per_heavy if key in heavy else 1
        weight = sum(run_cost(item) for item in tests_of[key])
        rank = 0 if test["sim"] == "icarus" else 1 if key in heavy else 3
        scheduler.submit((0, rank, -weight), threads,
                         lambda key=key, test=test, threads=threads:
                         start_build(key, test, threads))

    started = time.time()
    workers = [threading.Thread(target=scheduler.worker) for _ in range(options.jobs)]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()
    print(f"wall time {time.time() - started:.1f}s", flush=True)

    unexpected = 0
    summary = []
    for test, status, seconds, targets in sorted(results, key=lambda item: item[0]["name"]):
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
        for target in targets:
            summary.append(f"      {target}")
            print(f"      {target}")
    counts = {label: sum(1 for line in summary if line.startswith(label + " "))
              for label in ("PASS", "FAIL", "XFAIL", "XPASS")}
    total = ", ".join(f"{count} {label}" for label, count in counts.items())
    print(f"tests: {len(results)} run, {total}")
    (BUILD / "summary.txt").write_text("\n".join(summary) + f"\n{total}\n")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
