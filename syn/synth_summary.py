#!/usr/bin/env python3
"""Sum the block figures of make synth by unit and write summary.txt."""

import os
import re
import sys

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
MACRO = re.compile(r"^fake")
# Cell lines of yosys stat, count then optional area then type, or type then count
STAT_CELL = (re.compile(r"^\s+(\d+)\s+(?:[\d.eE+-]+\s+)?([A-Za-z_][\w$]*)\s*$"),
             re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\d+)\s*$"))
STAT_AREA = re.compile(r"Chip area for (?:top )?module '\\?(\S+)':\s+([\d.eE+-]+)")


def read_stat(path, block_names):
    """Cells, flops, macros and area of one block, leaving out the blocks below it."""
    counts = {}
    area = None
    with open(path) as handle:
        for line in handle:
            match = STAT_AREA.search(line)
            if match:
                area = float(match.group(2))
                continue
            match = STAT_CELL[0].match(line)
            if match:
                counts[match.group(2)] = int(match.group(1))
                continue
            match = STAT_CELL[1].match(line)
            if match:
                counts[match.group(1)] = int(match.group(2))
    cells = {name: count for name, count in counts.items()
             if name.endswith("_ASAP7_75t_R") or MACRO.match(name)}
    return {
        "cells": sum(count for name, count in cells.items() if name not in block_names),
        "flops": sum(count for name, count in cells.items() if FLOP.match(name)),
        "macros": sum(count for name, count in cells.items() if MACRO.match(name)),
        "area": area,
    }


def main():
    work, reports = sys.argv[1], sys.argv[2]
    with open(os.path.join(work, "blocks", "blocks.txt")) as handle:
        manifest = [line.split() for line in handle if line.strip()]
    block_names = {name for _, name in manifest}

    # Figures of every block that finished
    figures = {}
    for name in block_names:
        folder = os.path.join(work, name)
        stat = os.path.join(folder, "reports", "asap7", "tpz", "base", "synth_stat.txt")
        netlist = os.path.join(folder, "results", "asap7", "tpz", "base", "1_2_yosys.v")
        record = {"done": os.path.exists(os.path.join(folder, "done"))
                  and os.path.exists(stat) and os.path.exists(netlist)}
        if record["done"]:
            record.update(read_stat(stat, block_names))
        # The time file is opened when a block starts and filled when its flow
        # exits, so a block stopped from outside leaves it empty
        time_file = os.path.join(folder, "time.txt")
        record["state"] = "stopped" if os.path.exists(time_file) else "not run"
        if os.path.exists(time_file):
            words = open(time_file).read().split()
            if len(words) >= 2 and re.match(r"^[\d.]+$", words[-2]):
                record["state"] = "failed"
                record["seconds"] = float(words[-2])
                record["memory"] = int(words[-1])
        figures[name] = record

    slack = {}
    slack_file = os.path.join(reports, "slack.txt")
    if os.path.exists(slack_file):
        for line in open(slack_file):
            path, value = line.split()
            slack[path] = float(value)

    def unit_of(path):
        return path.split(".")[0] if path != "." else "tpz_top"

    def number(value, digits=0):
        return "-" if value is None else f"{value:,.{digits}f}"

    # Sums over instances, by unit and for the whole design
    units = {}
    for path, name in manifest:
        record = figures[name]
        unit = units.setdefault(unit_of(path), {"cells": 0, "flops": 0, "macros": 0,
                                                "area": 0.0, "slack": None, "missing": 0})
        if not record["done"]:
            unit["missing"] += 1
            continue
        for key in ("cells", "flops", "macros", "area"):
            unit[key] += record[key] or 0
        if path in slack:
            unit["slack"] = min(slack[path], unit["slack"] if unit["slack"] is not None else slack[path])
    total = {key: sum(unit[key] for unit in units.values())
             for key in ("cells", "flops", "macros", "area", "missing")}
    finished = sum(record["done"] for record in figures.values())

    lines = [
        f"worst slack  {number(slack.get('all'), 1)} ps at 2600 ps, WC corner, data pins",
        f"cells        {number(total['cells'])}",
        f"flops        {number(total['flops'])}",
        f"macros       {number(total['macros'])}",
        f"area         {number(total['area'])} um2",
        f"blocks       {finished} of {len(block_names)} synthesized",
        "",
        f"{'unit':<10} {'cells':>10} {'flops':>8} {'macros':>7} {'area (um2)':>11} "
        f"{'slack (ps)':>11}  missing blocks",
    ]
    for unit_name in sorted(units):
        unit = units[unit_name]
        lines.append(f"{unit_name:<10} {number(unit['cells']):>10} {number(unit['flops']):>8} "
                     f"{number(unit['macros']):>7} {number(unit['area']):>11} "
                     f"{number(unit['slack'], 1):>11}  {unit['missing']}")
    lines += ["", f"{'block':<34} {'module':<44} {'cells':>9} {'flops':>7} {'macros':>6} "
              f"{'area (um2)':>10} {'slack':>8} {'min':>5} {'GB':>5}"]
    for path, name in manifest:
        record = figures[name]
        memory = record.get("memory")
        lines.append(
            f"{path:<34} {name:<44} "
            f"{number(record.get('cells')) if record['done'] else record['state']:>9} "
            f"{number(record.get('flops')):>7} {number(record.get('macros')):>6} "
            f"{number(record.get('area')):>10} {number(slack.get(path), 1):>8} "
            f"{number(record.get('seconds', 0) / 60, 1) if 'seconds' in record else '-':>5} "
            f"{number(memory / 1e6, 1) if memory else '-':>5}")
    timing_time = os.path.join(reports, "timing.time")
    if os.path.exists(timing_time):
        words = open(timing_time).read().split()
        if len(words) >= 2 and re.match(r"^[\d.]+$", words[-2]):
            lines += ["", f"timing run   {float(words[-2]) / 60:.1f} min, "
                          f"{int(words[-1]) / 1e6:.1f} GB"]

    text = "\n".join(lines) + "\n"
    with open(os.path.join(reports, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")

    # Every block, the timing and every report must be there
    failures = [name for name, record in figures.items() if not record["done"]]
    if failures:
        print("synth: blocks not synthesized: " + " ".join(
            f"{name} ({figures[name]['state']})" for name in sorted(failures)))
    missing = [report for report in ("paths.rpt", "buses.rpt", "timing.rpt", "slack.txt")
               if not os.path.exists(os.path.join(reports, report))]
    if missing:
        print("synth: reports missing: " + " ".join(missing))
    if "all" not in slack:
        print("synth: no timed path")
    if failures or missing or "all" not in slack:
        sys.exit(1)


if __name__ == "__main__":
    main()
