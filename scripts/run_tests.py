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
import fcntl
import hashlib
import heapq
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
RUNTIME = pathlib.Path(os.environ.get("VERILATOR_RUNTIME", BUILD / "runtime"))

VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl/include",
]

# C++ optimization. A whole-design build is compiled at OPT_WHOLE only when
# its tests add up to more than LONG_RUNS of run cost, because -O1 doubles
# its C++ compile and pays back only on long runs (the four-node build).
OPT_WHOLE   = "-O1"
OPT_UNIT    = "-O1"
OPT_SLOW    = "-O0"
OPT_GLOBAL  = "-O1"
LONG_RUNS   = 60_000_000

# Whole-design builds at once, and job tokens for each one's C++ compile.
# Verilation is nearly serial and takes one token.
HEAVY_AT_ONCE = 4
HEAVY_SHARE   = 2

# Verilator inlines every task of a testbench into the coroutine of its
# initial block, which grows to 180,000 lines in a system build and takes
# gcc many minutes above -O0. A file that is mostly such code is moved to
# the slow list, so it compiles at OPT_SLOW while the design stays fast.
FUNCTION_START = re.compile(r"^\S[^;]*\)\s*\{$")
INITIAL_BLOCK = "___eval_initial__"

# The model makefiles take their own -j, never the jobserver of a calling make
BUILD_ENVIRONMENT = {name: value for name, value in os.environ.items()
                     if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}

VERILATOR_RUN = ["+verilator+rand+reset+2", "+verilator+seed+1"]

# Line, branch and cover point counts, one data file per test for make coverage
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/scope.vlt"]
COVERAGE_DIR = BUILD / "coverage"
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
    heavy = re.search(r"^(-f\s+rtl/gsf_(small|large)\.f|rtl/top/gsf_top\.v)\s*$", text,
                      re.M) is not None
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


def optimization(heavy, weight):
    """OPT_FAST in the environment (make test OPT_FAST=-O0) overrides the choice."""
    if os.environ.get("OPT_FAST"):
        return os.environ["OPT_FAST"]
    if not heavy:
        return OPT_UNIT
    return OPT_WHOLE if weight > LONG_RUNS else OPT_SLOW


def initial_share(path):
    lines = path.read_text(errors="replace").splitlines()
    inside = False
    count = 0
    for line in lines:
        if FUNCTION_START.match(line):
            inside = INITIAL_BLOCK in line
        count += inside
    return count / max(1, len(lines))


def demote_initial_blocks(obj, prefix):
    classes = obj / f"{prefix}_classes.mk"
    text = classes.read_text()
    moved = []
    for path in sorted(obj.glob(f"{prefix}___024root__*.cpp")):
        entry = f"  {path.stem} \\\n"
        if entry not in text or path.stem.endswith("__Slow") or initial_share(path) < 0.5:
            continue
        moved.append(path.stem)
        text = text.replace(entry, "", 1)
        text = text.replace("VM_CLASSES_SLOW += \\\n",
                            f"VM_CLASSES_SLOW += \\\n  {path.stem} \\\n", 1)
    classes.write_text(text)
    return moved


def step(cmd, log):
    started = time.time()
    result = subprocess.run(cmd, cwd=ROOT, env=BUILD_ENVIRONMENT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with log.open("a") as handle:
        handle.write(" ".join(cmd) + "\n" + result.stdout)
    return result.returncode == 0, time.time() - started


def verilate(key, test, threads, coverage):
    """First half of a Verilator build, or the whole of an Icarus build."""
    out = BUILD / key
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    log.write_text("")
    if test["sim"] == "icarus":
        exe = out / "sim.vvp"
        ok, seconds = step(["iverilog"] + ICARUS_FLAGS + [
            "-f", test["flist"], "-s", test["top"], "-o", str(exe)], log)
        return ok and exe.exists(), seconds
    obj = out / "obj"
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    ok, seconds = step(["verilator"] + flags + [
        "-f", test["flist"], "--top-module", test["top"],
        "-Mdir", str(obj), "-o", "sim", "--verilate-jobs", str(threads)], log)
    if ok:
        moved = demote_initial_blocks(obj, f"V{test['top']}")
        with log.open("a") as handle:
            handle.write(f"compiled at {OPT_SLOW}: {' '.join(moved) or 'none'}\n")
    return ok, seconds


def share_runtime(obj, prefix, log):
    """Every model links the same Verilator runtime objects, so they are
    compiled once per compile command and copied into each build."""
    classes = (obj / f"{prefix}_classes.mk").read_text()
    names = re.findall(r"^  (verilated\w*) \\$", classes, re.M)
    targets = [f"{name}.o" for name in names]
    plan = subprocess.run(["make", "-n", "-C", str(obj), "-f", f"{prefix}.mk",
                           f"OPT_GLOBAL={OPT_GLOBAL}"] + targets, env=BUILD_ENVIRONMENT,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    commands = [line for line in plan.stdout.splitlines() if line.startswith(("c++", "g++"))]
    if plan.returncode != 0 or not commands:
        return True
    folder = RUNTIME / hashlib.sha1("\n".join(commands).encode()).hexdigest()[:12]
    folder.mkdir(parents=True, exist_ok=True)
    with (folder / "lock").open("w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not all((folder / target).exists() for target in targets):
            ok, _ = step(["make", "-C", str(obj), "-f", f"{prefix}.mk", "-j", str(len(targets)),
                          f"OPT_GLOBAL={OPT_GLOBAL}"] + targets, log)
            if not ok:
                return False
            for target in targets:
                shutil.copy(obj / target, folder / f"{target}.part")
                os.replace(folder / f"{target}.part", folder / target)
        # A fresh copy is newer than the generated makefile, so make keeps it
        for target in targets:
            shutil.copy(folder / target, obj / target)
    return True


def compile_model(key, test, threads, opt):
    out = BUILD / key
    obj = out / "obj"
    prefix = f"V{test['top']}"
    log = out / "build.log"
    started = time.time()
    if not share_runtime(obj, prefix, log):
        return False, time.time() - started
    ok, _ = step(["make", "-C", str(obj), "-f", f"{prefix}.mk", "-j", str(threads),
                  f"OPT_FAST={opt}", f"OPT_SLOW={OPT_SLOW}",
                  f"OPT_GLOBAL={OPT_GLOBAL}"], log)
    ok = ok and (obj / "sim").exists()
    if ok:
        prune_objects(obj)
    return ok, time.time() - started


def prune_objects(obj):
    """Verilator writes every source again on each run, so make recompiles
    them all anyway. Only the model is kept, which cuts a whole test run's
    disk use from about 7 GB to a fraction of it."""
    for path in obj.iterdir():
        if path.name != "sim" and path.is_file():
            path.unlink()


def run(test, exe, timeout, coverage):
    out = BUILD / "logs"
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{test['name']}.log"
    data = COVERAGE_DIR / f"{test['name']}.dat"
    data.unlink(missing_ok=True)
    if test["sim"] == "verilator":
        cmd = [str(exe)] + VERILATOR_RUN + test["args"]
        if coverage:
            COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
            cmd.append(f"+verilator+coverage+file+{data}")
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
    parser.add_argument("--coverage", action="store_true",
                        help="instrument Verilator builds and keep each test's coverage data")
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

    heavy = {key for key, test in builds.items()
             if test["sim"] == "verilator" and file_list_facts(test["flist"])[0]}
    waiting_heavy = []
    heavy_running = [0]

    scheduler = Scheduler(options.jobs)
    results = []
    build_times = {}
    levels = {}
    lock = threading.Lock()

    def start_tests(key, exe):
        for test in tests_of[key]:
            if exe is None:
                with lock:
                    results.append((test, "FAIL (build failed)", 0.0, []))
                continue
            # Icarus runs last minutes even on a unit, so they start with the system tests
            rank = 2 if file_list_facts(test["flist"])[0] or test["sim"] == "icarus" else 4
            scheduler.submit((0, rank, -run_cost(test)), 1,
                             lambda test=test: record(run(test, exe, options.timeout, options.coverage)))

    def record(result):
        with lock:
            results.append(result)

    def finish_build(key, ok, phases):
        with lock:
            build_times[key] = (ok, phases)
        total = sum(phases)
        print(f"build {key:50s} {'ok' if ok else 'FAILED'} {total:6.1f}s", flush=True)
        if key in heavy:
            with lock:
                heavy_running[0] -= 1
                follower = waiting_heavy.pop(0) if waiting_heavy else None
            if follower:
                submit_build(*follower)
        exe = BUILD / key / ("sim.vvp" if builds[key]["sim"] == "icarus" else "obj/sim")
        start_tests(key, exe if ok else None)

    def second_half(key, test, first):
        threads = HEAVY_SHARE if key in heavy else 1
        try:
            opt = optimization(key in heavy, sum(run_cost(item) for item in tests_of[key]))
            with lock:
                levels[key] = opt
            ok, seconds = compile_model(key, test, threads, opt)
        except OSError as error:
            print(f"build {key}: {error}", flush=True)
            ok, seconds = False, 0.0
        finish_build(key, ok, (first, seconds))

    def first_half(key, test, priority):
        try:
            ok, seconds = verilate(key, test, 1, options.coverage)
        except OSError as error:
            print(f"build {key}: {error}", flush=True)
            ok, seconds = False, 0.0
        if ok and test["sim"] == "verilator":
            threads = HEAVY_SHARE if key in heavy else 1
            scheduler.submit(priority, threads,
                             lambda: second_half(key, test, seconds))
        else:
            finish_build(key, ok, (seconds,))

    def submit_build(key, test, priority):
        if key in heavy:
            with lock:
                if heavy_running[0] >= HEAVY_AT_ONCE:
                    waiting_heavy.append((key, test, priority))
                    return
                heavy_running[0] += 1
        scheduler.submit(priority, 1, lambda: first_half(key, test, priority))

    # Icarus builds take seconds, then the heavy builds, then the unit builds
    order = []
    for key, test in builds.items():
        weight = sum(run_cost(item) for item in tests_of[key])
        rank = 0 if test["sim"] == "icarus" else 1 if key in heavy else 3
        order.append(((0, rank, -weight), key, test))
    for priority, key, test in sorted(order, key=lambda item: item[0]):
        submit_build(key, test, priority)

    started = time.time()
    workers = [threading.Thread(target=scheduler.worker) for _ in range(options.jobs)]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()
    wall = time.time() - started
    print(f"wall time {wall:.1f}s", flush=True)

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

    builds_text = [f"{'build':40s} {'file list':32s} {'-O':4s} {'frontend':>8s} "
                   f"{'compile':>8s} {'total':>8s}"]
    for key, (ok, phases) in sorted(build_times.items(), key=lambda item: -sum(item[1][1])):
        second = f"{phases[1]:7.1f}s" if len(phases) > 1 else f"{'-':>8s}"
        flist = pathlib.Path(builds[key]["flist"]).name
        builds_text.append(f"{key:40s} {flist:32s} {levels.get(key, '-'):4s} {phases[0]:7.1f}s {second} "
                           f"{sum(phases):7.1f}s" + ("" if ok else "  FAILED"))
    opt = os.environ.get("OPT_FAST")
    flags = f"OPT_FAST={opt}" if opt else (
        f"OPT_FAST={OPT_WHOLE} (whole design, long runs), {OPT_SLOW} (whole design, "
        f"short runs), {OPT_UNIT} (units)")
    (BUILD / "summary.txt").write_text(
        "\n".join(builds_text) + "\n\n" + "\n".join(summary) + f"\n{total}\n\n"
        f"{flags}, OPT_SLOW={OPT_SLOW}, OPT_GLOBAL={OPT_GLOBAL}, {options.jobs} jobs\n"
        f"wall time {wall:.1f}s\n")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
