#!/usr/bin/env python3
# =============================================================================
# cov_run.py
# Builds and runs the test list with coverage
# =============================================================================

import argparse
import hashlib
import heapq
import itertools
import json
import os
import shlex
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))
import run_tests  # noqa: E402  the simulator runs of the tests left out
from jobs import Slots, cores  # noqa: E402


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------

def parse_list(path):
    tests = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 6 or words[1] not in ("req", "known"):
            sys.exit(f"{path}:{number}: cannot parse: {line}")
        name, status, top, flist, dut, seed = words[:6]
        extra = words[6:]
        tests.append(dict(name=name, status=status, top=top, flist=flist, dut=dut, seed=seed,
                          params=sorted(w for w in extra if w.startswith("-G")),
                          plusargs=[w for w in extra if not w.startswith("-G")]))
    return tests


def source_bytes(flist):
    total = 0
    base = os.path.dirname(flist)
    for line in open(flist):
        line = line.split("//", 1)[0].strip()
        if line.startswith("-F") or line.startswith("-f"):
            total += source_bytes(os.path.join(base, line[2:].strip()))
        elif line and not line.startswith(("-", "+")):
            path = os.path.join(base, line)
            total += os.path.getsize(path) if os.path.exists(path) else 0
    return total


def build_key(test):
    return (test["top"], test["flist"], tuple(test["params"]))


def build_name(key):
    top, flist, params = key
    stem = os.path.splitext(os.path.basename(flist))[0]
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:6]
    return f"{stem}.{top}.{digest}"


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

def build(key, folder, options):
    top, flist, params = key
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")
    optimized = top in options.optimize.split() and not params
    flags = options.make_flags if optimized else options.quick_flags
    command = (shlex.split(options.verilator)
               + ["-MAKEFLAGS", flags, "-j", str(options.threads), "-F", os.path.abspath(flist)]
               + [os.path.abspath(m) for m in options.models.split()]
               + list(params)
               + ["--top-module", top, "-Mdir", os.path.join(folder, "obj"), "-o", "sim"])
    with open(log, "w") as out:
        out.write(" ".join(shlex.quote(c) for c in command) + "\n")
        out.flush()
        code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    return code == 0, log


def run(test, binary, folder, options):
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "sim.log")
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = ([os.path.abspath(binary)]
               + test["plusargs"]
               + [f"+build={os.path.abspath(folder)}",
                  "+verilator+rand+reset+2",
                  f"+verilator+seed+{test['seed']}",
                  "+verilator+error+limit+1000",
                  f"+verilator+coverage+file+{data}"])
    try:
        with open(log, "w") as out:
            out.write(" ".join(shlex.quote(c) for c in command) + "\n")
            out.flush()
            code = subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=options.timeout).returncode
    except subprocess.TimeoutExpired:
        return False, f"wall-clock limit {options.timeout} s", log

    text = open(log, errors="replace").read().splitlines()[1:]
    if code:
        reason = f"exit {code}"
    elif not any(f"{line.strip()} ".startswith(f"PASS {test['name']} ") for line in text):
        reason = "no PASS line"
    elif any("FAIL" in line or "%Error" in line for line in text):
        reason = "FAIL or %Error in log"
    elif not os.path.exists(data):
        reason = "no coverage data"
    else:
        return True, "", log
    for line in text:
        if "%Error" in line or "FAIL" in line:
            reason += ": " + line.strip()[:160]
            break
    return False, reason, log


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--verilator", required=True)
    parser.add_argument("--models", default="")
    parser.add_argument("--make-flags", required=True)
    parser.add_argument("--quick-flags", required=True)
    parser.add_argument("--optimize", default="")
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default=None)
    parser.add_argument("--skip", default="")
    parser.add_argument("--skip-known", action="store_true")
    parser.add_argument("--shared-build", default=None)
    parser.add_argument("--run-id", default=None)
    options = parser.parse_args()
    options.build = os.path.abspath(options.build)

    tests = parse_list(options.list)
    if options.only:
        tests = [t for t in tests if t["name"] in options.only.split(",")]
        if not tests:
            sys.exit(f"no test named {options.only}")

    # Tests left out of the coverage runs keep their place in the cover point check through a run
    # in the simulator, which must pass.
    skipped = [t for t in tests if t["name"] in options.skip.split()]
    known = [t for t in tests if options.skip_known and t["status"] == "known" and t not in skipped]
    tests = [t for t in tests if t not in skipped and t not in known]

    groups = {}
    for test in tests:
        groups.setdefault(build_key(test), []).append(test)

    lock = threading.Lock()
    results = []
    start = time.time()
    slots = Slots(options.jobs)

    def report(test, passed, reason, seconds, log, simulator_only=False):
        with lock:
            results.append(dict(name=test["name"], status=test["status"], flist=test["flist"],
                                passed=passed, reason=reason, seconds=round(seconds, 1), log=log,
                                data=os.path.join(os.path.dirname(log), "coverage.dat"),
                                simulator_only=simulator_only))
            word = "PASS " if passed else ("KNOWN" if test["status"] == "known" else "FAIL ")
            print(f"{word} {test['name']:32s} {seconds:7.1f} s  {reason}", flush=True)

    # Every build and run holds a job slot, so at most --jobs are busy, or under make -j the slots
    # that make gives. Waiting jobs start in rank order: the largest build, then runs longest first
    # by their cycle limits, then the other builds largest first. A run is queued only once its
    # build is done, so the long top-level runs start as soon as they can and the unit builds fill
    # the slots around them.
    queue = []
    ready = threading.Condition(lock)
    serial = itertools.count()
    busy = [1]
    crashes = []

    def put(rank, work, *args):
        with ready:
            heapq.heappush(queue, (rank, next(serial), work, args))
            ready.notify()

    # A worker takes its slot before it picks a job, so that the job is the best one waiting when
    # the slot comes free. Under make -j a slot can take minutes to come.
    def worker():
        while True:
            with ready:
                while not queue and busy[0]:
                    ready.wait()
                if not queue:
                    ready.notify_all()
                    return
                busy[0] += 1
            with slots.slot():
                with ready:
                    job = heapq.heappop(queue) if queue else None
                if job:
                    _, _, work, args = job
                    try:
                        work(*args)
                    except Exception as error:
                        crashes.append(f"{work.__name__}{args[:1]}: {error!r}")
            with ready:
                busy[0] -= 1
                ready.notify_all()

    # The times printed start once the job has its slot.
    def run_one(test, binary):
        # Runs sit as deep as the simulator's, because some plusargs hold relative paths.
        folder = os.path.join(options.build, test["name"])
        began = time.time()
        passed, reason, log = run(test, binary, folder, options)
        report(test, passed, reason, time.time() - began, log)

    # With a run id, the simulator run is shared with the test target of the same make call.
    def simulate_one(test):
        shared = options.run_id and options.shared_build
        _, passed, reason, seconds, log = run_tests.run_once(
            simulated[test["name"]], options.shared_build if shared else options.build,
            options.timeout, slots, options.run_id if shared else None)
        reason = "not run under Verilator, " + ("passed in the simulator" if passed
                                                 else f"simulator run: {reason}")
        report(test, passed, reason, seconds, log, simulator_only=True)

    def build_one(key):
        folder = os.path.join(options.build, "builds", build_name(key))
        began = time.time()
        built, log = build(key, folder, options)
        print(f"BUILD {build_name(key):40s} {time.time() - began:7.1f} s"
              f"{'' if built else '  failed (' + log + ')'}", flush=True)
        for test in groups[key]:
            if built:
                put((1, -run_tests.cycles(simulated[test["name"]])), run_one, test,
                    os.path.join(folder, "obj", "sim"))
            else:
                report(test, False, f"build failed ({log})", 0.0, log)

    simulated = {t["name"]: t for t in run_tests.parse(options.list)}

    # A simulator run shared with the test target can wait a long time for that target's run. It
    # waits in a thread of its own, so that it keeps no worker from the builds and runs.
    def wait_for(test):
        try:
            simulate_one(test)
        except Exception as error:
            crashes.append(f"simulate_one({test['name']}): {error!r}")

    waiting = [threading.Thread(target=wait_for, args=(test,)) for test in skipped]
    for thread in waiting:
        thread.start()

    # The smallest build runs alone beside the largest, so that the Verilator runtime library that
    # it compiles is in the compiler cache for every other build. The largest starts at once
    # because its runs are the longest.
    order = sorted(groups, key=lambda key: (-source_bytes(key[1]), -len(groups[key])))
    if len(order) > 1:
        put((0, 0), build_one, order.pop(0))
    workers = [threading.Thread(target=worker) for _ in range(options.jobs)]
    for thread in workers:
        thread.start()
    try:
        if order:
            with slots.slot():
                build_one(order.pop())
        for key in order:
            put((2, -source_bytes(key[1])), build_one, key)
    finally:
        with ready:
            busy[0] -= 1
            ready.notify_all()
    for thread in workers + waiting:
        thread.join()
    if crashes:
        sys.exit("coverage runner: " + "; ".join(crashes))

    # A known failing test is never merged, so it is not run at all.
    for test in known:
        report(test, False, "known failing, not run under Verilator", 0.0, "")

    results.sort(key=lambda r: r["name"])
    summary = dict(seconds=round(time.time() - start, 1), tests=results)
    with open(os.path.join(options.build, "results.json"), "w") as out:
        json.dump(summary, out, indent=1)

    failed = [r for r in results if not r["passed"] and r["status"] == "req"]
    known = [r for r in results if not r["passed"] and r["status"] == "known"]
    print(f"{len(results) - len(failed) - len(known)} passed, {len(failed)} failed, "
          f"{len(known)} known failing, {summary['seconds']} s")
    sys.exit(1 if failed or not results else 0)


if __name__ == "__main__":
    main()
