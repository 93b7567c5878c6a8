#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/mutants.tsv."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Share of the 30 mutants per unit
QUOTA = {"ctl": 4, "fetch": 5, "pre": 4, "rmd": 4, "rdo": 5, "tree": 4, "out": 4}

# Test that each unit's mutants run against
UNIT_TEST = {
    "ctl": "test-top-quick",
    "fetch": "test-fetch",
    "pre": "test-top-quick",
    "rmd": "test-rmd",
    "rdo": "test-rdo",
    "tree": "test-top-quick",
    "out": "test-top-quick",
}

# Build step of each test, run first so that a build error is never counted as a kill
BUILD_OF = {"test-top-quick": "top-tb", "test-fetch": "fetch-tb", "test-rdo": "rdo-tb", "test-rmd": "rmd-tb"}

# Fault operators, tried in this order; the first that matches a line is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!]) < (?!=)", " <= "),
    (r"(?<![<>=!]) > (?!=)", " >= "),
    (r" >= ", " > "),
    (r"(?<![+]) \+ (?![+])", " - "),
    (r"(?<![-]) - (?![-])", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"\b(if|else|case)\b|valid|ready|state|count|busy|done|full|empty|last|first|release|pending")
SKIP = re.compile(
    r"^\s*(//|import|module|endmodule|input|output|localparam|parameter|typedef|logic|assert|assume|cover|\$)"
)


def candidate_lines(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        text = path.read_text().splitlines()
        for number, line in enumerate(text, start=1):
            code = line.split("//")[0]
            if not code.strip() or SKIP.search(code):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = re.sub(pattern, replacement, code, count=1) + line[len(code):]
                    kind = "control" if CONTROL.search(code) else "data"
                    lines.append((path.relative_to(ROOT).as_posix(), number, line, new, kind))
                    break
    return lines


def shuffled(items, seed):
    # shuf with a fixed random source, so the draw can be repeated
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + i * 104729) % 251 for i in range(1 << 16)))
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True,
                         check=True)
    return [items[int(i)] for i in out.stdout.split()]


def draw():
    if TABLE.exists():
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; the table is drawn once")
    rows = []
    for seed, (unit, quota) in enumerate(QUOTA.items(), start=1):
        pool = shuffled(candidate_lines(unit), seed)
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        picks = []
        while len(picks) < quota and (control or data):
            control_turn = (len(rows) + len(picks)) % 2 == 0
            want = control if (control_turn and control) or not data else data
            picks.append(want.pop(0))
        if len(picks) < quota:
            sys.exit(f"unit {unit}: only {len(picks)} candidate lines")
        for path, number, old, new, kind in picks:
            rows.append({"id": len(rows) + 1, "unit": unit, "kind": kind, "file": path, "line": number,
                         "old": old.strip(), "new": new.strip(), "test": UNIT_TEST[unit]})
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"drew {len(rows)} mutants into {TABLE.relative_to(ROOT)}")
    return 0


def read_table():
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def refresh():
    # Rows follow their line when the file moves it, and leave the table only when the line is gone
    rows = read_table()
    kept = []
    for row in rows:
        text = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).exists() else []
        matches = [n for n, line in enumerate(text, start=1) if line.strip() == row["old"]]
        if int(row["line"]) in matches:
            kept.append(row)
        elif len(matches) == 1:
            row["line"] = str(matches[0])
            kept.append(row)
        else:
            print(f"mutant {row['id']} leaves the table: line gone from {row['file']}")
    taken = {(row["file"], int(row["line"])) for row in kept}
    next_id = max(int(row["id"]) for row in rows) + 1

    # Later draws only add rows, up to each unit's share
    for seed, (unit, quota) in enumerate(QUOTA.items(), start=1):
        have = [row for row in kept if row["unit"] == unit]
        pool = [c for c in shuffled(candidate_lines(unit), seed + 100) if (c[0], c[1]) not in taken]
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        while len(have) < quota and (control or data):
            control_turn = sum(1 for row in have if row["kind"] == "control") <= len(have) // 2
            want = control if (control_turn and control) or not data else data
            path, number, old, new, kind = want.pop(0)
            row = {"id": str(next_id), "unit": unit, "kind": kind, "file": path, "line": str(number),
                   "old": old.strip(), "new": new.strip(), "test": UNIT_TEST[unit]}
            next_id += 1
            kept.append(row)
            have.append(row)
            print(f"mutant {row['id']} added: {unit} {path}:{number}")
    write_table(kept)
    return 0


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "Makefile"]:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy2(source, work / item)
    # The model and the pictures do not depend on the RTL, so every copy reuses them
    for item in ["model", "pics"]:
        shutil.copytree(ROOT / "build" / item, work / "build" / item)


def apply(work, row):
    target = work / row["file"]
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(text) or text[number - 1].strip() != row["old"]:
        return False
    line = text[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    text[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(text))
    return True


def run_one(row, timeout, jobs):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    copy_tree(work)
    if not apply(work, row):
        return "line gone"
    make = ["make", "-C", str(work), f"JOBS={jobs}", f"TEST_JOBS={jobs}"]
    with (work / "run.log").open("w") as log:
        try:
            build = subprocess.run(make + [BUILD_OF[row["test"]]], stdout=log, stderr=subprocess.STDOUT,
                                   timeout=timeout)
            if build.returncode != 0:
                return "build error"
            test = subprocess.run(make + [row["test"]], stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            # A wall-clock time-out is not a kill; only the testbench's own watchdog counts
            return "time-out"
    return "killed" if test.returncode != 0 else "survived"


def file_list(root, list_file):
    files = []
    for line in (root / list_file).read_text().split():
        if line == "-f":
            continue
        if line.endswith(".f"):
            files += file_list(root, line)
        else:
            files.append(str(root / line))
    return files


def prove_equivalent(row, timeout):
    # eqy compares the mutated module with the original over the whole design's sources
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    top = re.search(r"^module\s+(\w+)", (ROOT / row["file"]).read_text(), re.M).group(1)
    script = []
    for side, root in (("gold", ROOT), ("gate", work)):
        script += [f"[{side}]", f"read_slang --allow-toplevel-iface-ports --top {top} " + " ".join(file_list(root, "rtl/tpz.f")),
                   f"prep -top {top}", "memory_map", "opt -full", ""]
    script += ["[strategy simple]", "use sat", "depth 5", ""]
    (work / "equiv.eqy").write_text("\n".join(script))
    try:
        result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def read_reasons(path):
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            if line.strip():
                mutant, reason = line.split("\t", 1)
                reasons[mutant] = reason
    return reasons


def run(units, ids, timeout, parallel):
    rows = read_table()
    waived = read_reasons(WAIVERS)
    equivalent = read_reasons(EQUIVALENT)
    if len(waived) > 2:
        sys.exit("at most two survivors may be waived")
    subprocess.run(["make", "-C", str(ROOT), "model-lib", "pictures"], check=True, stdout=subprocess.DEVNULL)
    chosen = [row for row in rows if row["unit"] in units and (not ids or row["id"] in ids)]
    jobs = max(1, (os.cpu_count() or 2) // parallel)
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, timeout, jobs), chosen))
    killed = failed = 0
    for row, verdict in zip(chosen, verdicts):
        if verdict == "survived" and row["id"] in equivalent:
            verdict = "survived, proved equivalent by eqy" if prove_equivalent(row, timeout) else \
                "survived, eqy did not prove it equivalent"
        if verdict == "killed" or verdict.endswith("proved equivalent by eqy"):
            killed += 1
        elif verdict == "survived" and row["id"] in waived:
            verdict = f"survived, waived: {waived[row['id']]}"
            killed += 1
        else:
            failed += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict}", flush=True)
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    sub.add_parser("refresh")
    runner = sub.add_parser("run")
    runner.add_argument("--units", default=",".join(QUOTA))
    runner.add_argument("--ids", default="")
    runner.add_argument("--timeout", type=int, default=1800)
    runner.add_argument("--parallel", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    if args.command == "draw":
        return draw()
    if args.command == "refresh":
        return refresh()
    ids = set(args.ids.split(",")) if args.ids else set()
    return run(set(args.units.split(",")), ids, args.timeout, args.parallel)


if __name__ == "__main__":
    sys.exit(main())
