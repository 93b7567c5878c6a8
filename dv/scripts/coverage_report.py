#!/usr/bin/env python3
"""Merges the Verilator coverage files of a test run and reports RTL line, branch and cover-point
coverage."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected 'file|module|lines|cover TARGET reason'")
            kind, target = words[0], words[1]
            if kind == "lines":
                name, _, span = target.rpartition(":")
                first, _, last = span.partition("-")
                rules.append(("lines", name, int(first), int(last or first)))
            elif kind in ("file", "module", "cover"):
                rules.append((kind, target, 0, 0))
            else:
                sys.exit(f"{path}:{number}: unknown kind {kind}")
    return rules


def excluded(rules, path, line, module):
    for kind, target, first, last in rules:
        if kind == "file" and path == target:
            return True
        if kind == "module" and module == target:
            return True
        if kind == "lines" and path == target and first <= line <= last:
            return True
    return False


def cover_name(fields):
    module = fields.get("page", "").partition("/")[2]
    return f"{module}.{fields.get('o', '')}"


def report_covers(covers, waived):
    status = 0
    if not covers:
        print("FAIL: no cover points found in rtl/chk; the build needs --coverage-user")
        return 1
    unknown = sorted(waived - covers.keys())
    for name in unknown:
        print(f"FAIL: excluded cover point {name} does not exist")
        status = 1
    print(f"{'cover point':56} {'hits':>10}")
    for name in sorted(covers):
        count = covers[name]
        note = ""
        if count == 0 and name in waived:
            note = "  excluded"
        elif count == 0:
            note = "  MISSED"
            status = 1
        elif name in waived:
            note = "  hit, exclusion not needed"
        print(f"{name:56} {count:10d}{note}")
    missed = sum(1 for name, count in covers.items() if count == 0 and name not in waived)
    print(f"cover points: {len(covers)}, missed {missed}, excluded {len(waived & covers.keys())}")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of per-test coverage files")
    parser.add_argument("--merged", required=True, help="merged coverage file to write")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, default=90.0, help="percent for lines and branches")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--misses", type=int, default=20, help="uncovered points to list")
    args = parser.parse_args()

    inputs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not inputs:
        sys.exit(f"FAIL: no coverage data in {args.data}; the testbench must write it at exit")
    subprocess.run([args.tool, "--write", args.merged] + inputs, check=True)

    rules = read_exclusions(args.exclusions)
    waived = {target for kind, target, *_ in rules if kind == "cover"}

    # Instances of one module share a source point, which counts as hit if any instance hit it
    hits = {}
    covers = {}
    with open(args.merged) as handle:
        for text in handle:
            match = POINT.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(FIELD.findall(match.group(1)))
            path = os.path.relpath(fields.get("f", ""))
            kind = fields.get("t", "")
            # Cover points are named checker.label, summed over instances
            if kind == "user" and path.startswith(os.path.join("rtl", "chk")):
                name = cover_name(fields)
                covers[name] = covers.get(name, 0) + int(match.group(2))
                continue
            if kind not in ("line", "branch"):
                continue
            if not path.startswith("rtl" + os.sep) or path.startswith(os.path.join("rtl", "chk")):
                continue
            line = int(fields.get("l", 0))
            module = fields.get("page", "").partition("/")[2]
            if excluded(rules, path, line, module):
                continue
            key = (kind, path, line, fields.get("n", ""), fields.get("o", ""))
            hits[key] = hits.get(key, 0) + int(match.group(2))

    totals = collections.Counter()
    covered = collections.Counter()
    for (kind, *_), count in hits.items():
        totals[kind] += 1
        covered[kind] += count > 0

    status = 0
    print(f"{'kind':8} {'covered':>8} {'points':>8} {'percent':>8}")
    for kind in ("line", "branch"):
        if totals[kind] == 0:
            print(f"FAIL: no {kind} points found in rtl/")
            status = 1
            continue
        percent = 100.0 * covered[kind] / totals[kind]
        print(f"{kind:8} {covered[kind]:8d} {totals[kind]:8d} {percent:7.1f}%")
        if percent < args.minimum:
            status = 1

    status |= report_covers(covers, waived)

    misses = sorted(key for key, count in hits.items() if count == 0)
    if misses:
        print(f"first {min(args.misses, len(misses))} of {len(misses)} uncovered points:")
        for kind, path, line, _, what in misses[:args.misses]:
            print(f"    {path}:{line} {kind} {what}")
    print(("PASS" if status == 0 else "FAIL") +
          f": minimum {args.minimum:.0f}% of lines and branches, every cover point hit or excluded")
    return status


if __name__ == "__main__":
    sys.exit(main())
