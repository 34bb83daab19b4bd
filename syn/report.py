#!/usr/bin/env python3
"""Tables of cells, area, macros and slow-corner slack from syn/run.sh folders."""

import argparse
import json
import re
import sys
from pathlib import Path

MACRO_PREFIX = "fake"
WIDE_ARRAY_BITS = 4096
NUMBER = r"[\d.]+(?:E[+-]\d+)?"


class ReportError(Exception):
    pass


def one_file(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{folder}: expected one {pattern}, found {len(found)}")
    return found[0]


def read_black_boxes(path):
    """Names of the black-box modules that syn/run.sh wrote for the timer."""
    return set(re.findall(r"^module\s+\\?(\S+)", path.read_text(), re.M))


def read_stat(path, black_box_names):
    """Cell counts and area of the top module, and of each kept module, from synth_stat.txt."""
    text = path.read_text()
    if "=== design hierarchy ===" in text:
        hierarchy, totals = text.split("=== design hierarchy ===", 1)[1].split("\n\n", 1)
        modules = {}
        for line in hierarchy.splitlines():
            match = re.match(r"^\s+(\d+)\s+(" + NUMBER + r")\s+(\S+)\s*$", line)
            if match:
                modules[match.group(3)] = (int(match.group(1)), float(match.group(2)))
            elif line.strip() and not line.strip().startswith(("+", "|")):
                raise ReportError(f"{path}: unparsed hierarchy line: {line!r}")
    else:
        totals = text
        modules = {}
    cells = re.search(r"^\s+(\d+)\s+" + NUMBER + r"\s+cells\s*$", totals, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?([^']+)': (" + NUMBER + ")", totals)
    if not cells or not area:
        raise ReportError(f"{path}: no cell count or chip area")
    macros = {}
    for match in re.finditer(r"^\s+(\d+)\s+" + NUMBER + r"\s+(" + MACRO_PREFIX + r"\w+)\s*$", totals, re.M):
        macros[match.group(2)] = int(match.group(1))
    black_boxes = 0
    for match in re.finditer(r"^\s+(\d+)\s+-?\s+(\S+)\s*$", totals, re.M):
        if match.group(2).lstrip("\\") in black_box_names:
            black_boxes += int(match.group(1))
    unknown = [
        name
        for name in re.findall(r"Area for cell type \\?(\S+) is unknown", totals)
        if name not in black_box_names
    ]
    if unknown:
        raise ReportError(f"{path}: cells without a Liberty area: {', '.join(sorted(set(unknown)))}")
    return {
        "top": area.group(1),
        "cells": int(cells.group(1)),
        "area": float(area.group(2)),
        "macros": macros,
        "black_boxes": black_boxes,
        "modules": modules,
    }


def read_paths(lines):
    """Start, end and slack of each path in an OpenSTA report_checks section."""
    paths = []
    start = end = None
    for line in lines:
        if line.startswith("Startpoint: "):
            start = line.split()[1]
        elif line.startswith("Endpoint: "):
            end = line.split()[1]
        elif re.search(r"\bslack \((MET|VIOLATED)\)", line):
            if start is None or end is None:
                raise ReportError(f"slack without start and end point: {line!r}")
            paths.append({"slack": float(line.split()[0]), "start": start, "end": end})
            start = end = None
        elif "No paths found" in line:
            paths.append(None)
    return paths


def read_timing(path):
    """Summary figures, worst paths and the worst path per top-level group, from syn_timing.rpt."""
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "syn_timing corner WC" or lines[-1] != "syn_timing end":
        raise ReportError(f"{path}: report is cut off or has no header")
    summary = {}
    for key in ("worst_slack", "total_negative_slack", "endpoints_failing"):
        match = [line for line in lines[1:4] if line.startswith(key + " ")]
        if not match:
            raise ReportError(f"{path}: no {key} line")
        summary[key] = float(match[0].split()[1])
    marks = [index for index, line in enumerate(lines) if line.startswith("syn_unit ")]
    bounds = marks + [len(lines) - 1]
    summary["worst"] = [p for p in read_paths(lines[4 : bounds[0]]) if p]
    if not summary["worst"]:
        raise ReportError(f"{path}: no worst path")
    groups = {}
    for first, last in zip(bounds, bounds[1:]):
        fields = lines[first].split()
        if len(fields) != 4 or fields[2] != "endpoints" or not fields[3].isdigit():
            raise ReportError(f"{path}: unparsed group line: {lines[first]!r}")
        name = fields[1]
        if int(fields[3]) == 0:
            raise ReportError(f"{path}: group {name} has no endpoints or pins")
        found = read_paths(lines[first + 1 : last])
        if len(found) != 1:
            raise ReportError(f"{path}: group {name} has {len(found)} paths")
        groups[name] = found[0]
    summary["groups"] = groups
    return summary


def read_wide_arrays(path):
    """Arrays over 4,096 bits that synthesis kept in flip-flops, from the flow's mem.json."""
    modules = json.loads(path.read_text())["modules"]
    wide = set()
    for name, module in modules.items():
        for cell in module["cells"].values():
            if not cell["type"].startswith("$mem"):
                continue
            rows = int(cell["parameters"]["SIZE"], 2)
            width = int(cell["parameters"]["WIDTH"], 2)
            if rows * width > WIDE_ARRAY_BITS:
                wide.add(f"{name.split('$')[-1]} {rows}x{width}")
    return sorted(wide)


def read_run(folder):
    reports = one_file(folder, "reports/asap7/*/base")
    logs = one_file(folder, "logs/asap7/*/base")
    results = one_file(folder, "results/asap7/*/base")
    black_box_names = read_black_boxes(results / "syn_black_boxes.v")
    run = read_stat(reports / "synth_stat.txt", black_box_names)
    run["black_box_names"] = black_box_names
    run["timing"] = read_timing(reports / "syn_timing.rpt")
    run["wide"] = read_wide_arrays(results / "mem.json")
    yosys_log = (logs / "1_2_yosys.log").read_text()
    scripts = re.findall(r"Using ABC (area|speed) script", yosys_log)
    if len(set(scripts)) != 1:
        raise ReportError(f"{logs}: ABC script not found in 1_2_yosys.log")
    run["abc"] = scripts[0]
    run["steps"] = {}
    for step, log in (("elaborate", "1_1_yosys_canonicalize.log"), ("synthesize", "1_2_yosys.log")):
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", (logs / log).read_text())
        if not match:
            raise ReportError(f"{logs / log}: no elapsed time")
        hours, minutes, seconds = match.groups()
        run["steps"][step] = int(hours or 0) * 3600 + int(minutes) * 60 + round(float(seconds))
    steps = (folder / "steps.txt").read_text().split() if (folder / "steps.txt").exists() else []
    if len(steps) != 5 or steps[0] != "syn_steps":
        raise ReportError(f"{folder}: no steps.txt with the timing step")
    run["steps"]["time"] = int(steps[4])
    run["name"] = re.sub(r"^(?:[a-z0-9]+_)?syn_", "", folder.name)
    return run


def macro_text(macros):
    return ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"


def slack_text(path):
    return "no path" if path is None else f"{path['slack']:.0f}"


def print_table(rows, heads):
    widths = [max(len(str(row[column])) for row in rows + [heads]) for column in range(len(heads))]
    for row in [heads, ["-" * width for width in widths]] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="build/syn_<build>_<design> folders")
    args = parser.parse_args()

    runs = []
    try:
        for folder in args.folders:
            runs.append(read_run(folder))
    except (ReportError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    rows = []
    for run in runs:
        timing = run["timing"]
        worst = timing["worst"][0]
        rows.append(
            [
                run["name"],
                run["cells"],
                f"{run['area']:.0f}",
                macro_text(run["macros"]),
                f"{timing['worst_slack']:.0f}",
                int(timing["endpoints_failing"]),
                worst["start"],
                worst["end"],
            ]
        )
    print("Synthesis and slow-corner timing (ps, um^2)")
    print_table(rows, ["design", "cells", "area", "macros", "slack", "failing", "start", "end"])

    for run in runs:
        steps = ", ".join(f"{step} {seconds} s" for step, seconds in run["steps"].items())
        print(
            f"\n{run['name']}: ABC {run['abc']} script, {steps}, "
            f"{run['black_boxes']} black boxes"
        )
        units = [
            [name.split("$")[-1], cells, f"{area:.0f}"]
            for name, (cells, area) in run["modules"].items()
            if name.count(".") == 1 and name not in run["black_box_names"]
        ]
        if units:
            print_table(units, ["instance", "cells", "area"])
        groups = [
            [name, slack_text(path), path["start"] if path else "", path["end"] if path else ""]
            for name, path in sorted(run["timing"]["groups"].items())
        ]
        print_table(groups, ["group", "slack", "start", "end"])
        if run["wide"]:
            print(f"arrays over {WIDE_ARRAY_BITS} bits in flip-flops: " + "; ".join(run["wide"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
