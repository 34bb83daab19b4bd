#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails, including on the testbench's cycle
watchdog. A build error or a wall-clock time-out is reported as such and is
never counted as a kill.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"


def run_proof(row, script, timeout):
    """An equivalence proof stands in for a test of a mutant that no test can see."""
    try:
        result = subprocess.run(["bash", str(ROOT / script)], cwd=ROOT, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout"
    (WORK / f"{row['id']}_proof.log").write_text(result.stdout + result.stderr)
    return row["id"], "proved" if result.returncode == 0 else "proof-failed"


def side_table(name):
    """Rows of a tab-separated side table, header skipped."""
    text = (ROOT / "dv" / "mutants" / name).read_text()
    return [line.split("\t") for line in text.splitlines()[1:] if line.strip()]


def run_one(row, timeout, proofs, archive, test=None):
    if row["id"] in proofs:
        return run_proof(row, proofs[row["id"]], timeout)
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    subprocess.run(["tar", "-x", "-C", str(copy)], input=archive, check=True)

    source = copy / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    # The drawn line, or the nearest line with its text if edits above it moved it
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row["id"], "line-gone"
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))

    # cocotb ends the simulation at the first failed test, since one failure kills
    env = dict(os.environ, COCOTB_MAX_FAILURES="1")
    env.pop("AGT_COVERAGE", None)
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                 test or row["test"]], cwd=copy, capture_output=True, text=True,
                                timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout"
    (copy / "pytest.log").write_text(result.stdout + result.stderr)
    output = result.stdout + result.stderr
    if result.returncode == 0:
        return row["id"], "survived"
    # cocotb announces the simulator once the model has built
    if "Running on Verilator" not in output:
        return row["id"], "build-error"
    return row["id"], "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--test", help="run the selected mutants against this test instead")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutants selected")
        return 1

    proofs = {fields[0]: fields[1] for fields in side_table("equivalent.tsv")}
    waived = {fields[0] for fields in side_table("waivers.tsv")}

    # The committed tree, taken once, so work in progress never leaks into a run
    archive = subprocess.run(["git", "archive", "HEAD", "rtl", "dv"], cwd=ROOT,
                             capture_output=True, check=True).stdout
    WORK.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(pool.map(lambda row: run_one(row, args.timeout, proofs, archive, args.test), rows))

    failures = 0
    for row in rows:
        outcome = results[row["id"]]
        note = " (waived)" if outcome == "survived" and row["id"] in waived else ""
        print(f"{row['id']}\t{row['unit']}\t{outcome}{note}")
        if outcome not in ("killed", "proved") and not note:
            failures += 1
    killed = sum(1 for outcome in results.values() if outcome == "killed")
    proved = sum(1 for outcome in results.values() if outcome == "proved")
    print(f"{killed} killed, {proved} proved equivalent, {failures} not killed or not run")
    print(f"mutants: {len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
