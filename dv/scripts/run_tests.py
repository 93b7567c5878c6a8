#!/usr/bin/env python3
"""Runs the tests of one or more test lists and prints one PASS or FAIL line per test."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import threading
import time

HASH_LINE = re.compile(r"^stream hash syn ([0-9a-f]+) rec ([0-9a-f]+)$", re.M)
MEASURE_LINE = re.compile(r"^(measure|target): (.*)$", re.M)


def parse_list(path, build):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            head, sep, command = line.partition(" : ")
            if not sep:
                sys.exit(f"{path}:{number}: expected 'name [key=value ...] : command'")
            words = head.split()
            options = dict(word.split("=", 1) for word in words[1:])
            tests.append({
                "name": words[0],
                "set": options.get("set", "test"),
                "same": options.get("same"),
                "timeout": float(options.get("timeout", 0)) or None,
                "known": options.get("known"),
                "argv": shlex.split(command.replace("{build}", build)),
            })
    return tests


# Set under --stop-on-fail once a test has failed on its own verdict
STOP = threading.Event()


def execute(argv, log, timeout):
    # The child is polled, so a stop ends it as well as its time-out does
    start = time.monotonic()
    try:
        process = subprocess.Popen(argv, stdout=log, stderr=subprocess.STDOUT)
    except OSError as failure:
        return -1, f"cannot run: {failure}"
    while True:
        try:
            code = process.wait(timeout=1)
            return code, None if code == 0 else f"exit code {code}"
        except subprocess.TimeoutExpired:
            pass
        if STOP.is_set() or time.monotonic() - start > timeout:
            process.kill()
            process.wait()
            return -1, "stopped" if STOP.is_set() else f"timed out after {timeout:.0f} s"


def run_one(test, log_dir, default_timeout, coverage_dir, stop_on_fail):
    start = time.monotonic()
    log_path = os.path.join(log_dir, test["name"] + ".log")
    timeout = test["timeout"] or default_timeout
    argv = test["argv"]
    # One data file per test, so parallel runs never write the same file
    if coverage_dir:
        argv = argv + [f"+verilator+coverage+file+{os.path.join(coverage_dir, test['name'])}.dat"]
    # Output goes straight to the log, so a long run can be followed while it works
    with open(log_path, "w") as log:
        if STOP.is_set():
            code, reason = -1, "stopped"
        else:
            code, reason = execute(argv, log, timeout)
    with open(log_path, errors="replace") as log:
        output = log.read()

    # A zero exit code without the testbench's own PASS line is still a failure
    if reason is None and not re.search(r"^PASS", output, re.M):
        reason = "no PASS line"
    match = HASH_LINE.search(output)
    measures = [m.group(2) for m in MEASURE_LINE.finditer(output)]
    result = {
        "code": code,
        "measures": measures,
        "test": test,
        "passed": reason is None,
        "reason": reason,
        "seconds": time.monotonic() - start,
        "hash": match.groups() if match else None,
        "output": output,
        "log": log_path,
    }
    if stop_on_fail and own_verdict(result) and (not test["known"] or hides_error(result)):
        STOP.set()
    return result


# Exit codes of a testbench when missed targets are its only errors
KNOWN_CODES = {"cycle-budget": 3, "quality": 4, "fetch-budget": 3}


# A test known to miss a cycle budget or the quality target must still be bit-exact, so any other
# error fails it
def hides_error(result):
    code = KNOWN_CODES.get(result["test"]["known"])
    return code is not None and result["code"] != code


# A failed check or the cycle watchdog, as against a time-out, a crash or a program that did not start
def own_verdict(result):
    return result["code"] > 0 or result["reason"] == "no PASS line"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lists", nargs="+", help="test list files")
    parser.add_argument("--build", default="build", help="build folder, substituted for {build}")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per test")
    parser.add_argument("--filter", default="*", help="glob on test names")
    parser.add_argument("--set", default="test", help="run the tests of this set= only")
    parser.add_argument("--logs", help="log folder, build/logs by default")
    parser.add_argument("--coverage", help="folder for one Verilator coverage file per test")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="end the run after the first test that fails a check, as a mutant run needs")
    args = parser.parse_args()

    tests = []
    for path in args.lists:
        tests += [t for t in parse_list(path, args.build)
                  if t["set"] == args.set and fnmatch.fnmatch(t["name"], args.filter)]
    log_dir = args.logs or os.path.join(args.build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)

    # Tests with a longer time-out start first, so a long picture does not start last and hold up
    # the whole list. Results are still printed in list order.
    order = sorted(range(len(tests)), key=lambda i: -(tests[i]["timeout"] or 0))
    passed = failed = known = stopped = 0
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [None] * len(tests)
        for i in order:
            futures[i] = pool.submit(run_one, tests[i], log_dir, args.timeout, args.coverage,
                                     args.stop_on_fail)
        for future in futures:
            result = future.result()
            results.append(result)
            name = result["test"]["name"]
            if result["reason"] == "stopped":
                stopped += 1
                print(f"STOPPED {name} ({result['seconds']:.1f} s) after an earlier failure", flush=True)
            elif result["passed"]:
                passed += 1
                note = ", listed as a known failure" if result["test"]["known"] else ""
                print(f"PASS {name} ({result['seconds']:.1f} s{note})", flush=True)
            elif result["test"]["known"] and not hides_error(result):
                # A known failure stays in the list and is reported, but does not fail the run
                known += 1
                print(f"KNOWN FAIL {name} ({result['seconds']:.1f} s): {result['reason']}, known issue "
                      f"{result['test']['known']}, log {result['log']}", flush=True)
            else:
                failed += 1
                print(f"FAIL {name} ({result['seconds']:.1f} s): {result['reason']}, "
                      f"log {result['log']}", flush=True)
                lines = result["output"].splitlines()
                errors = [l for l in lines if l.startswith(("ERROR", "FAIL")) or "%Error" in l]
                for line in errors[:8]:
                    print(f"    {line}")
                # A randomized test is repeated from its seed and the pictures it drew
                for line in dict.fromkeys(l for l in lines if l.startswith("random ")):
                    print(f"    {line}")
            for line in result["measures"]:
                print(f"    {line}", flush=True)

    # Runs of one group must give the same streams
    groups = {}
    for result in results:
        if result["test"]["same"]:
            groups.setdefault(result["test"]["same"], []).append(result)
    for group, members in sorted(groups.items()):
        if any(m["reason"] == "stopped" for m in members):
            continue
        hashes = {m["hash"] for m in members}
        names = ", ".join(m["test"]["name"] for m in members)
        # Each member is judged on its own above, so only the hashes count here
        if len(members) > 1 and len(hashes) == 1 and None not in hashes:
            passed += 1
            print(f"PASS same-streams {group} ({names})")
        else:
            failed += 1
            detail = "; ".join(f"{m['test']['name']} {m['hash']}" for m in members)
            print(f"FAIL same-streams {group}: {detail}")

    # Longest tests first, to show where the time of the list goes
    longest = sorted((r for r in results if r["reason"] != "stopped"), key=lambda r: -r["seconds"])[:5]
    print("longest: " + ", ".join(f"{r['test']['name']} {r['seconds']:.0f} s" for r in longest))
    print(f"summed test time: {sum(r['seconds'] for r in results):.0f} s on {args.jobs} jobs")
    if known:
        print(f"{known} known failures, each listed in the README")
    if stopped:
        print(f"{stopped} tests stopped after the first failure")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
