#!/usr/bin/env python3
"""Merges the coverage data of a test run and reports lines, branches and cover points.

The exit code is 1 when a unit is below the line or branch target or a cover
point was not hit, and when a check cannot run: no data, a failed merge, an RTL
file without coverage data and no exclusion, an exclusion without a reason or
matching nothing, a cover point without a counter, or a report section that was
not written.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TARGET = 90.0
SECTIONS = ["Lines and branches by unit", "Lines and branches by file", "Exclusions",
            "Cover points", "Cover properties of the RTL", "Target"]


def rtl_path(name):
    """The repository path of an RTL source, or None for anything else."""
    match = re.search(r"(?:^|/)(rtl/[^ ]+\.sv)$", name)
    return match.group(1) if match else None


def side_table(name):
    lines = (HERE / name).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def merge(data_files, merged, info):
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)


def read_info(info):
    """Per RTL file, line hit counts and branch hit counts keyed by line and name."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            current = rtl_path(text[3:])
        elif current is None:
            continue
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            lines[current][int(number)] = lines[current].get(int(number), 0) + int(count)
        elif text.startswith("BRDA:"):
            number, block, name, count = text[5:].split(",")
            key = (int(number), block, name)
            hits = 0 if count == "-" else int(count)
            branches[current][key] = branches[current].get(key, 0) + hits
    return lines, branches


def read_user_points(merged):
    """Cover property counts keyed by the cover module and the path below its instance."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in merged.read_text().splitlines():
        match = pattern.match(text)
        if not match:
            continue
        fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")
                      if "\x02" in field)
        if fields.get("t") != "user":
            continue
        # Parameterized modules get a suffix such as __Tz19 on their page, and an
        # unnamed property is known by its file and line
        module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
        hierarchy = fields.get("h", "").split(".")
        below = [part for index, part in enumerate(hierarchy)
                 if any(step.startswith("u_cover") for step in hierarchy[:index])]
        if not below:
            label = fields.get("o", "")
            below = [f"{label}@{Path(fields.get('f', '')).name}:{fields.get('l', '')}"]
        points[".".join([module] + below)] += int(match.group(2))
    return points


def excluded_lines(path, lines):
    """The line numbers of an exclusion: all, a range N-M, or a function by its name."""
    if lines == "all":
        return None
    if lines.startswith("function "):
        name = lines.split()[1]
        text = (ROOT / path).read_text().splitlines()
        start = next((index for index, line in enumerate(text)
                      if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line)), None)
        if start is None:
            return set()
        end = next(index for index in range(start, len(text))
                   if text[index].strip().startswith("endfunction"))
        return set(range(start + 1, end + 2))
    first, _, last = lines.partition("-")
    return set(range(int(first), int(last or first) + 1))


def apply_exclusions(lines, branches, exclusions, problems):
    applied = []
    for row in exclusions:
        removed = 0
        for path in [p for p in set(lines) | set(branches) if fnmatch.fnmatchcase(p, row["file"])]:
            numbers = excluded_lines(path, row["lines"])
            for number in [n for n in lines.get(path, {}) if numbers is None or n in numbers]:
                del lines[path][number]
                removed += 1
            for key in [k for k in branches.get(path, {}) if numbers is None or k[0] in numbers]:
                del branches[path][key]
                removed += 1
            if numbers is None:
                lines.pop(path, None)
                branches.pop(path, None)
        if not row.get("reason", "").strip():
            problems.append(f"exclusion {row['file']} {row['lines']} has no reason")
        if removed == 0 and row["lines"] != "all":
            problems.append(f"exclusion {row['file']} {row['lines']} matches no coverage point")
        applied.append((row, removed))
    return applied


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(counts):
    return sum(1 for count in counts.values() if count > 0), len(counts)


def passed_tests(results):
    """Node ids, relative to dv/, of the tests that passed in the run's JUnit file."""
    passed = set()
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if any(child.tag in ("failure", "error", "skipped") for child in case):
            continue
        classname = case.get("classname", "")
        parts = classname.split(".")
        path = "/".join(parts) + ".py"
        passed.add(f"{path}::{case.get('name')}")
    return passed


def cover_point_rows(points, passed, problems):
    rows = []
    for row in side_table("cover_points.tsv"):
        if row["check"] == "property":
            results = []
            for required in row["points"].split():
                pattern = point_pattern(required)
                counts = [count for name, count in points.items() if pattern.fullmatch(name)]
                if not counts:
                    problems.append(f"cover point {row['id']}: no counter named {required}")
                    results.append(None)
                elif "*" in required:
                    # Every instance of an indexed point must be hit
                    results.append(min(counts))
                else:
                    results.append(sum(counts))
            evidence = ", ".join("none" if value is None else str(value) for value in results)
            hit = all(value for value in results)
        elif row["check"] == "test":
            results = [any(point_pattern(pattern).fullmatch(test) for test in passed)
                       for pattern in row["points"].split()]
            evidence = f"{sum(results)} of {len(results)} tests passed"
            hit = all(results)
        else:
            problems.append(f"cover point {row['id']}: unknown check {row['check']}")
            continue
        rows.append((row, hit, evidence))
    return rows


def point_pattern(required):
    """A point name, | between alternatives and * for any text."""
    alternatives = [re.escape(name).replace(r"\*", ".*") for name in required.split("|")]
    return re.compile("|".join(f"(?:{alternative})" for alternative in alternatives))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, default=ROOT / "build" / "coverage" / "data")
    parser.add_argument("--results", type=Path, default=ROOT / "build" / "coverage" / "results.xml")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    args = parser.parse_args()

    problems = []
    data_files = sorted(args.data.glob("*.dat"))
    if not data_files:
        print(f"error: no coverage data in {args.data}", file=sys.stderr)
        return 1
    merged = args.out / "merged.dat"
    info = args.out / "merged.info"
    merge(data_files, merged, info)
    lines, branches = read_info(info)
    exclusions = side_table("exclusions.tsv")
    applied = apply_exclusions(lines, branches, exclusions, problems)

    # Every RTL file has data or a whole-file exclusion. A file of the file
    # lists without any point has no statement that Verilator counts (a package
    # of types, or instances and assignments only), once the top-level builds ran.
    # The full build's top level is built without coverage (dv/conftest.py)
    for build in ("top_small",):
        if not any(path.name.startswith(build + "-") for path in data_files):
            problems.append(f"no coverage data of the {build} build")
    listed = set()
    for file_list in ("agt_full.f",):
        for entry in (ROOT / "rtl" / file_list).read_text().splitlines():
            entry = entry.split("//")[0].strip()
            if entry.endswith(".sv"):
                listed.add(f"rtl/{entry}")
    excluded_files = [row["file"] for row in exclusions if row["lines"] == "all"]
    uncounted = []
    for source in sorted(ROOT.glob("rtl/**/*.sv")):
        path = str(source.relative_to(ROOT))
        if any(fnmatch.fnmatchcase(path, pattern) for pattern in excluded_files):
            continue
        if path not in lines and path not in branches:
            if path in listed:
                uncounted.append(path)
            else:
                problems.append(f"{path}: no coverage data")

    points = read_user_points(merged)
    passed = passed_tests(args.results) if args.results.exists() else set()
    if not args.results.exists():
        problems.append(f"{args.results}: no test results for the test-based cover points")
    cover_rows = cover_point_rows(points, passed, problems)

    report = []
    written = []

    def section(title):
        written.append(title)
        report.extend(["", title, "-" * len(title)])

    report.append(f"Coverage of {len(data_files)} simulator runs, target {TARGET:.0f}% of lines "
                  f"and of branches per unit")

    units = defaultdict(lambda: [0, 0, 0, 0])
    for path in sorted(set(lines) | set(branches)):
        unit = path.split("/")[1]
        line_hit, line_total = figures(lines.get(path, {}))
        branch_hit, branch_total = figures(branches.get(path, {}))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            units[unit][index] += value

    section("Lines and branches by unit")
    report.append(f"{'unit':10} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}  target")
    missed = []
    totals = [0, 0, 0, 0]
    for unit, (line_hit, line_total, branch_hit, branch_total) in sorted(units.items()):
        line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
        met = line_pct >= TARGET and branch_pct >= TARGET
        if not met:
            missed.append(unit)
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        report.append(f"{unit:10} {line_hit:>7}/{line_total:<7} {line_pct:6.1f}% "
                      f"{branch_hit:>7}/{branch_total:<7} {branch_pct:6.1f}%  "
                      f"{'met' if met else 'MISSED'}")
    report.append(f"{'all':10} {totals[0]:>7}/{totals[1]:<7} {percent(totals[0], totals[1]):6.1f}% "
                  f"{totals[2]:>7}/{totals[3]:<7} {percent(totals[2], totals[3]):6.1f}%")

    section("Lines and branches by file")
    for path in sorted(set(lines) | set(branches)):
        line_hit, line_total = figures(lines.get(path, {}))
        branch_hit, branch_total = figures(branches.get(path, {}))
        report.append(f"{path:40} {line_hit:>6}/{line_total:<6} "
                      f"{percent(line_hit, line_total):6.1f}% {branch_hit:>6}/{branch_total:<6} "
                      f"{percent(branch_hit, branch_total):6.1f}%")

    for path in uncounted:
        report.append(f"{path:40} no statement that Verilator counts")

    section("Exclusions")
    if not applied:
        report.append("none")
    for row, removed in applied:
        report.append(f"{row['file']} lines {row['lines']}: {removed} points. {row['reason']}")

    section("Cover points")
    for row, hit, evidence in cover_rows:
        report.append(f"{row['id']:26} {'hit' if hit else 'MISSED':7} {row['check']:9} "
                      f"{evidence:24} {row['description']}")
    missed_points = [row["id"] for row, hit, _ in cover_rows if not hit]

    section("Cover properties of the RTL")
    rtl_points = {name: count for name, count in points.items() if not name.startswith("agt_cover_")}
    for name, count in sorted(rtl_points.items()):
        report.append(f"{name:50} {count:>10}  {'hit' if count else 'MISSED'}")
    if not rtl_points:
        report.append("none")

    section("Target")
    if missed:
        report.append(f"Target MISSED: below {TARGET:.0f}% of lines or branches in "
                      f"{', '.join(missed)}.")
    else:
        report.append(f"Target met: every unit at {TARGET:.0f}% of lines and branches or above.")
    if missed_points:
        report.append(f"Cover points MISSED: {', '.join(missed_points)}.")
    else:
        report.append("Every cover point was hit.")

    for title in SECTIONS:
        if title not in written:
            problems.append(f"report section {title!r} was not written")
    if problems:
        report.extend(["", "Errors", "------", *problems])

    text = "\n".join(report) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text)
    status = 0
    if problems:
        print(f"error: coverage report incomplete, {len(problems)} problems", file=sys.stderr)
        status = 1
    if missed:
        print(f"error: below {TARGET:.0f}% of lines or branches in {', '.join(missed)}",
              file=sys.stderr)
        status = 1
    if missed_points:
        print(f"error: cover points not hit: {', '.join(missed_points)}", file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
