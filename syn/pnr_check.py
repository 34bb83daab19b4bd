#!/usr/bin/env python3
"""Table of layout figures from syn/pnr.sh folders, failing on any open, DRC or negative slack."""

import argparse
import re
import sys
from pathlib import Path

from report import read_stat

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def one_file(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{folder}: expected one {pattern}, found {len(found)}")
    return found[0]


def read_summary(path):
    lines = path.read_text().splitlines()
    if len(lines) < 2 or not lines[0].startswith("pnr_summary ") or lines[-1] != "pnr_summary end":
        raise ReportError(f"{path}: summary is cut off or has no header")
    figures = {}
    for line in lines[1:-1]:
        fields = line.split()
        if len(fields) == 3 and fields[0] in ("setup", "hold") and fields[1] in CORNERS:
            figures[(fields[0], fields[1])] = float(fields[2])
        elif len(fields) == 2 and fields[0] in ("unrouted", "cells"):
            figures[fields[0]] = int(fields[1])
        elif len(fields) == 2 and fields[0] == "area":
            figures["area"] = float(fields[1])
        else:
            raise ReportError(f"{path}: unparsed line: {line!r}")
    needed = [(check, corner) for check in ("setup", "hold") for corner in CORNERS]
    missing = [key for key in needed + ["unrouted", "cells", "area"] if key not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {missing}")
    return figures


def read_drc(path):
    """Violations left by the detailed router, from its final DRC report."""
    text = path.read_text()
    count = len(re.findall(r"^\s*violation type:", text, re.M))
    if text.strip() and count == 0:
        raise ReportError(f"{path}: not empty and no violation lines")
    return count


def read_peak_memory(logs):
    peaks = []
    for log in logs.glob("*.log"):
        peaks += [int(value) for value in re.findall(r"Peak memory: (\d+)KB", log.read_text())]
    if not peaks:
        raise ReportError(f"{logs}: no peak memory in the step logs")
    return max(peaks) / 1e6


def read_run(folder):
    run_file = folder / "run.txt"
    if not run_file.exists():
        raise ReportError(f"{folder}: no run.txt, the run did not end")
    fields = run_file.read_text().split()
    if len(fields) != 7 or fields[0] != "pnr_run" or fields[3] != "status" or fields[5] != "wall":
        raise ReportError(f"{run_file}: unparsed")
    run = {"design": fields[1], "build": fields[2], "status": fields[4], "wall": int(fields[6]) / 60}
    reports = one_file(folder, "reports/asap7/*/base")
    synthesized = read_stat(reports / "synth_stat.txt", set())["cells"]
    run["synthesized"] = synthesized
    if run["status"] == "large":
        return run
    if run["status"] != "0":
        raise ReportError(f"{folder}: the flow stopped with status {run['status']}, see flow.log")
    run.update(read_summary(reports / "pnr_summary.rpt"))
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.exists():
        raise ReportError(f"{folder}: no 5_route_drc.rpt")
    run["drc"] = read_drc(drc_report)
    run["memory"] = read_peak_memory(one_file(folder, "logs/asap7/*/base"))
    return run


def faults(run):
    found = []
    if run["unrouted"]:
        found.append(f"{run['unrouted']} unrouted nets")
    if run["drc"]:
        found.append(f"{run['drc']} DRC violations")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if run[(check, corner)] < 0:
                found.append(f"{check} slack {run[(check, corner)]:.0f} ps at {corner}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="<build>_<design> folders of syn/pnr.sh")
    folders = parser.parse_args().folders
    heads = ["Design", "Build", "Cells", "Placed", "Area", "WC setup", "WC hold", "BC setup", "BC hold",
             "DRC", "Unrouted", "Wall min", "Peak GB", "Result"]
    rows = []
    failed = 0
    for folder in folders:
        try:
            run = read_run(folder)
        except (ReportError, OSError) as error:
            print(f"error: {error}", file=sys.stderr)
            rows.append([folder.name] + ["-"] * (len(heads) - 2) + ["no figures"])
            failed += 1
            continue
        if run["status"] == "large":
            print(f"error: {run['design']} ({run['build']}): {run['synthesized']:,} cells, not placed", file=sys.stderr)
            rows.append([run["design"], run["build"], f"{run['synthesized']:,}"] + ["-"] * (len(heads) - 4)
                        + ["over limit"])
            failed += 1
            continue
        found = faults(run)
        failed += bool(found)
        for fault in found:
            print(f"error: {run['design']} ({run['build']}): {fault}", file=sys.stderr)
        rows.append([run["design"], run["build"], f"{run['synthesized']:,}", f"{run['cells']:,}", f"{run['area']:,.0f}"]
                    + [f"{run[(check, corner)]:+.0f}" for corner in CORNERS for check in ("setup", "hold")]
                    + [run["drc"], run["unrouted"], f"{run['wall']:.1f}", f"{run['memory']:.1f}",
                       "fail" if found else "pass"])
    widths = [max(len(str(row[column])) for row in rows + [heads]) for column in range(len(heads))]
    border = ["=" * width for width in widths]
    for row in [border, heads, border] + rows + [border]:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
