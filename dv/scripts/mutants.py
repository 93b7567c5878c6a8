#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/mutants.tsv."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
BUILD = ROOT / "build"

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

# Build step of each test, run first so that a build error is never counted as a kill. A row whose
# test is formal:NAME runs the proof syn/formal/NAME.sby instead, which needs no build.
BUILD_OF = {"test-top-quick": "top-tb", "test-fetch": "fetch-tb", "test-rdo": "rdo-tb", "test-rmd": "rmd-tb"}

# Bound of a formal row, in clocks from reset
BMC_DEPTH = 40

# Rough cost of a row, so the long builds start first
COST = {"test-top-quick": 4, "test-rdo": 3, "test-rmd": 2, "test-fetch": 1}

# A failed test line of run_tests.py, and the reasons that are not the testbench's own verdict
FAIL_LINE = re.compile(r"^FAIL (\S+)(?: \([0-9.]+ s\))?:? (.*)$", re.M)
NOT_A_KILL = re.compile(r"^(timed out after|cannot run|exit code -)")

# Each row sets its own job counts, so the jobserver of a calling make is not passed on
CHILD_ENV = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}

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
    source = BUILD / "mutants" / "random_source"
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


def prepare(row):
    # The model and the pictures do not depend on the RTL, so every copy reuses them
    work = BUILD / "mutants" / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "syn"]:
        shutil.copytree(ROOT / item, work / item, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy2(ROOT / "Makefile", work / "Makefile")
    (work / "build").mkdir()
    shutil.copytree(BUILD / "model", work / "build" / "model")
    (work / "build" / "pics").symlink_to(BUILD / "pics")

    target = work / row["file"]
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(text) or text[number - 1].strip() != row["old"]:
        return None
    line = text[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    text[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(text))
    return work


def test_verdict(output):
    # Killed when the testbench itself failed a test, its cycle watchdog included. A wall-clock
    # time-out, a program that cannot start or one ended by a signal decides nothing.
    reasons = [match.group(2) for match in FAIL_LINE.finditer(output)]
    if any(not NOT_A_KILL.match(reason) for reason in reasons):
        return "killed"
    if reasons:
        return "time-out or crash, not a kill"
    return None


def run_test(work, row, timeout, jobs):
    # The first failed check decides the row, so the rest of its list is not run
    make = ["make", "-C", str(work), "BUILD=build", f"JOBS={jobs}", f"TEST_JOBS={jobs}", "TEST_FLAGS=--stop-on-fail"]
    with (work / "run.log").open("w") as log:
        try:
            build = subprocess.run(make + [BUILD_OF[row["test"]]], stdout=log, stderr=subprocess.STDOUT,
                                   timeout=timeout, env=CHILD_ENV)
            if build.returncode != 0:
                return "build error"
            log.write(f"==== {row['test']}\n")
            log.flush()
            test = subprocess.run(make + [row["test"]], stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                                  env=CHILD_ENV)
        except subprocess.TimeoutExpired:
            return "time-out, not a kill"
    output = (work / "run.log").read_text(errors="replace").partition(f"==== {row['test']}\n")[2]
    verdict = test_verdict(output)
    if verdict:
        return verdict
    if test.returncode != 0:
        return "test step failed without a test verdict"
    return "survived"


def bounded_script(text):
    # The proof's own script, run as a bounded check from reset. A failed induction step is no
    # counterexample, so the mutant run keeps only the base case, made deeper.
    lines = []
    section = None
    for line in text.splitlines():
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            section = header.group(1)
            lines.append(line)
            if section == "options":
                lines += ["mode bmc", f"depth {BMC_DEPTH}"]
            elif section == "engines":
                lines.append("smtbmc bitwuzla")
            continue
        if section == "options" and re.match(r"^\s*(mode|depth)\b", line):
            continue
        if section == "engines" and line.strip() and not line.startswith("#"):
            continue
        lines.append(line)
    return "\n".join(lines) + "\n"


def run_proof(work, name, timeout):
    # An assertion that fails within the bound is a kill; an error or a time-out is not
    folder = work / "syn" / "formal"
    script = folder / f"mutant_{name}.sby"
    script.write_text(bounded_script((folder / f"{name}.sby").read_text()))
    with (work / "run.log").open("w") as log:
        try:
            subprocess.run(["sby", "-f", "-d", str(work / "build" / "formal" / name), script.name], cwd=folder,
                           stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "time-out, not a kill"
    output = (work / "run.log").read_text(errors="replace")
    if re.search(r"DONE \(FAIL\b", output):
        return "killed"
    if re.search(r"DONE \(PASS\b", output):
        return "survived"
    if re.search(r"DONE \(ERROR\b", output):
        return "build error"
    return "proof undecided"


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


def module_of(row):
    return re.search(r"^module\s+(\w+)", (ROOT / row["file"]).read_text(), re.M).group(1)


def read_side(root, top):
    return [f"read_slang --allow-toplevel-iface-ports --top {top} " + " ".join(file_list(root, "rtl/tpz.f")),
            f"prep -top {top}", "memory_map", "opt -full"]


def prove_equivalent(work, row, timeout, jobs):
    # eqy compares the mutated module with the original over the whole design's sources
    top = module_of(row)
    script = []
    for side, root in (("gold", ROOT), ("gate", work)):
        script += [f"[{side}]"] + read_side(root, top) + [""]
    script += ["[strategy simple]", "use sat", "depth 5", ""]
    (work / "equiv.eqy").write_text("\n".join(script))
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "equiv.eqy"], cwd=work, capture_output=True,
                                text=True, timeout=timeout, env=CHILD_ENV)
    except subprocess.TimeoutExpired:
        return False
    (work / "equiv.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def run_row(row, timeout, jobs, equivalent):
    start = time.monotonic()
    work = prepare(row)
    if work is None:
        verdict = "line gone"
    else:
        # A listed equivalent mutant is proved first, because no test can kill it once proved
        proved = row["id"] in equivalent and prove_equivalent(work, row, timeout, jobs)
        if proved:
            verdict = "proved equivalent by eqy"
        elif row["test"].startswith("formal:"):
            verdict = run_proof(work, row["test"].partition(":")[2], timeout)
        else:
            verdict = run_test(work, row, timeout, jobs)
        if row["id"] in equivalent and not proved:
            verdict += ", eqy did not prove it equivalent"
    return verdict, time.monotonic() - start


def read_reasons(path):
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            if line.strip():
                mutant, reason = line.split("\t", 1)
                reasons[mutant] = reason
    return reasons


def run(units, ids, timeout, cores):
    rows = read_table()
    waived = read_reasons(WAIVERS)
    equivalent = read_reasons(EQUIVALENT)
    if len(waived) > 2:
        sys.exit("at most two survivors may be waived")
    for row in rows:
        test = row["test"]
        proof = ROOT / "syn" / "formal" / f"{test.partition(':')[2]}.sby"
        if test not in BUILD_OF and not (test.startswith("formal:") and proof.exists()):
            sys.exit(f"mutant {row['id']}: unknown test {test}")
    subprocess.run(["make", "-C", str(ROOT), f"BUILD={BUILD}", "model-lib", "pictures"], check=True,
                   stdout=subprocess.DEVNULL)
    chosen = [row for row in rows if row["unit"] in units and (not ids or row["id"] in ids)]
    if not chosen:
        sys.exit("no mutant chosen")

    # With ccache, the unmutated testbenches are built first on every core, so that each row
    # compiles only the files of its model that the mutant changed
    if os.environ.get("OBJCACHE") == "ccache":
        start = time.monotonic()
        builds = sorted({BUILD_OF[row["test"]] for row in chosen if row["test"] in BUILD_OF})
        subprocess.run(["make", "-C", str(ROOT), f"BUILD={BUILD}", f"JOBS={cores}", f"RDO_TB_JOBS={cores}",
                        f"RMD_TB_JOBS={cores}"] + builds, check=True,
                       stdout=subprocess.DEVNULL, env=CHILD_ENV)
        print(f"unmutated builds ({', '.join(builds)}): {time.monotonic() - start:.0f} s", flush=True)

    # Two cores per row, as many rows at once as the cores allow
    parallel = max(1, cores // 2)
    jobs = max(1, cores // parallel)
    order = sorted(chosen, key=lambda row: -(COST.get(row["test"], 0) + 2 * (row["id"] in equivalent)))

    # Each row is printed when it ends, so a long run can be followed
    killed = failed = 0
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        futures = {pool.submit(run_row, row, timeout, jobs, equivalent): row for row in order}
        for future in as_completed(futures):
            row = futures[future]
            verdict, seconds = future.result()
            if verdict == "killed" or verdict.startswith(("killed,", "proved equivalent")):
                killed += 1
            elif verdict.startswith("survived") and row["id"] in waived:
                verdict = f"{verdict}, waived: {waived[row['id']]}"
                killed += 1
            else:
                failed += 1
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} ({row['test']}, {seconds:.0f} s): "
                  f"{verdict}", flush=True)
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    global BUILD
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build", help="build folder, as make's BUILD")
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("draw")
    sub.add_parser("refresh")
    runner = sub.add_parser("run")
    runner.add_argument("--units", default=",".join(QUOTA))
    runner.add_argument("--ids", default="")
    runner.add_argument("--timeout", type=int, default=1800, help="seconds per build, test or proof")
    runner.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="cores for all rows together")
    args = parser.parse_args()
    BUILD = (ROOT / args.build).resolve()
    if args.command == "draw":
        return draw()
    if args.command == "refresh":
        return refresh()
    ids = set(args.ids.split(",")) if args.ids else set()
    return run(set(args.units.split(",")), ids, args.timeout, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
