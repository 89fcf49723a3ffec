#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Runs the simulation test list in parallel
# =============================================================================
"""Each line of the list: name status top flist dut seed [plusargs...].

status is `req` (must pass) or `known` (listed in doc/known_issues.rst; run and
reported, but its failure does not fail the run). dut is the module started from
random state, or `-`.
"""

import argparse
import concurrent.futures
import fcntl
import json
import os
import subprocess
import sys
import time

from jobs import Slots, cores


def parse(path):
    tests = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 6 or words[1] not in ("req", "known"):
            sys.exit(f"{path}:{number}: cannot parse: {line}")
        name, status, top, flist, dut, seed = words[:6]
        tests.append(dict(name=name, status=status, top=top, flist=flist,
                          dut=None if dut == "-" else dut, seed=seed,
                          args=" ".join(words[6:])))
    return tests


def cycles(test):
    """The test's cycle limit, which puts the longest runs first."""
    for word in test["args"].split():
        if word.startswith("+timeout_cycles="):
            return int(word.split("=", 1)[1])
    return 0


def run(test, build, timeout):
    folder = os.path.join(build, test["name"])
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "sim.log")
    command = ["make", "-s", "--no-print-directory", "sim-one",
               f"TOP={test['top']}", f"FLIST={test['flist']}", f"SEED={test['seed']}",
               f"BUILD={folder}", f"ARGS={test['args']} +build={os.path.abspath(folder)}"]
    if test["dut"]:
        command.append(f"DUT={test['dut']}")
    start = time.time()
    try:
        with open(log, "w") as out:
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        text = open(log, errors="replace").read()
        passed = code == 0 and f"PASS {test['name']}" in text and "FAIL" not in text
        reason = "" if passed else (f"exit {code}" if code else "no PASS line")
    except subprocess.TimeoutExpired:
        passed, reason = False, f"wall-clock limit {timeout} s"
    return test, passed, reason, time.time() - start, log


def run_once(test, build, timeout, slots, run_id=None):
    """Runs the test in a job slot. With run_id, a runner that finds the test already run under the
    same id takes that verdict, so that the test and coverage targets of one make call share a run."""
    if not run_id:
        with slots.slot():
            return run(test, build, timeout)
    folder = os.path.join(build, test["name"])
    os.makedirs(folder, exist_ok=True)
    saved = os.path.join(folder, "verdict.json")

    # The lock is held without a slot while the other runner simulates.
    with open(os.path.join(folder, "verdict.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(saved):
            verdict = json.load(open(saved))
            if verdict["run_id"] == run_id:
                return test, verdict["passed"], verdict["reason"], verdict["seconds"], verdict["log"]
        with slots.slot():
            result = run(test, build, timeout)
        with open(saved, "w") as out:
            json.dump(dict(run_id=run_id, passed=result[1], reason=result[2], seconds=result[3],
                           log=result[4]), out)
        return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--only", default=None)
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--run-id", default=None)
    options = parser.parse_args()

    tests = parse(options.list)
    if options.only:
        tests = [t for t in tests if t["name"] == options.only]
        if not tests:
            sys.exit(f"no test named {options.only}")

    slots = Slots(options.jobs)

    def run_in_slot(test):
        return run_once(test, options.build, options.timeout, slots, options.run_id)

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_in_slot, t) for t in sorted(tests, key=lambda t: -cycles(t))]
        for future in concurrent.futures.as_completed(futures):
            test, ok, reason, seconds, log = future.result()
            if ok:
                passed += 1
                print(f"PASS  {test['name']:32s} {seconds:7.1f} s", flush=True)
            elif test["status"] == "known":
                known += 1
                print(f"KNOWN {test['name']:32s} {seconds:7.1f} s  {reason}  ({log})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {test['name']:32s} {seconds:7.1f} s  {reason}  ({log})", flush=True)

    print(f"known issues failing: {known}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not tests else 0)


if __name__ == "__main__":
    main()
