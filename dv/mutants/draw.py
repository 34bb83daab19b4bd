#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table (deliberate test bugs).

Lines are drawn with shuf from a fixed random source, half from control lines
and half from datapath lines, and each gets the first operator of a fixed list
that applies. Rows already in the table are kept, so later draws only add rows.
"""
import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=[^=])", ">"),
    (r">=", "<"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![-=<>])>(?![>=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"!(?!=)", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|busy|pending|gnt|grant|req|done|abort|kill|"
    r"fault|err|head|tail|credit|full|empty|claim|owner|epoch|ref|commit|lap|pass|rst"
)

UNIT_TESTS = {
    "common": "dv/unit/common/test_common.py::test_common",
    "spad": "dv/unit/spad/test_spad.py::test_spad[small]",
    "ntt": "dv/unit/ntt/test_ntt_small.py::test_transforms_small",
    "perm": "dv/unit/ntt/test_ntt_small.py::test_transforms_small",
    "strm": "dv/unit/strm/test_strm.py::test_strm[small]",
    "cmd": "dv/unit/cmd/test_cmd.py::test_cmd[small]",
    "csr": "dv/unit/csr/test_csr.py::test_csr[small]",
    "param": "dv/unit/csr/test_csr.py::test_csr[small]",
    "alu": "dv/unit/alu/test_alu_small.py::test_alu_small",
    "bconv": "dv/unit/bconv/test_bconv_small.py::test_bconv_small",
}


def changed_lines(path, since):
    """Line numbers that git shows as added or changed since a revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(first, first + count))
    return lines


def candidate_lines(units, pattern="*.sv", since=None):
    """Yield (file, line number, text) of eligible RTL lines."""
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob(pattern)):
            changed = changed_lines(path, since) if since else None
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if stripped.startswith("`endif"):
                    in_checks = False
                if in_checks or not stripped or stripped.startswith("//"):
                    continue
                if changed is not None and number not in changed:
                    continue
                if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|"
                            r"end|begin|assign\s+\w+\s*=\s*'0)", stripped):
                    continue
                if "$" in stripped or "for (" in stripped:
                    continue
                yield path.relative_to(ROOT).as_posix(), number, text


ASSIGNMENT = re.compile(r"^\s*[\w.\[\]:+\-' ]+<=")
DECLARATION = re.compile(r"^\s*[\w:]+\s*(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*;")


def mutate(text):
    code = text.split("//")[0]
    if DECLARATION.match(code):
        return None
    # A nonblocking assignment's arrow is not an operator to mutate
    start = ASSIGNMENT.match(code).end() if ASSIGNMENT.match(code) else 0
    for pattern, replacement in OPERATORS:
        for match in re.compile(pattern).finditer(code, start):
            # Bounds and indices in brackets are mostly constant, and a changed
            # one selects past its vector, which fails to build
            if code.count("[", 0, match.start()) > code.count("]", 0, match.start()):
                continue
            new = code[:match.start()] + replacement + code[match.end():]
            return new + text[len(code):]
    return None


def shuffled(items, seed):
    """Order items with shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + i * 104729) % 251 for i in range(1 << 16)))
    text = "\n".join(str(i) for i in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                           capture_output=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--files", default="*.sv", help="file name pattern within each unit")
    parser.add_argument("--test", help="test that runs the drawn rows, instead of the unit's")
    parser.add_argument("--first-id", type=int, help="number of the first drawn row, above ids in use")
    parser.add_argument("--since", help="draw only lines changed since this git revision")
    parser.add_argument("--class", dest="kind", choices=["control", "datapath"],
                        help="draw every row from this class instead of half from each")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    control, datapath = [], []
    for file, number, text in candidate_lines(args.units, args.files, args.since):
        if (file, str(number)) in taken or mutate(text) is None:
            continue
        (control if CONTROL_WORDS.search(text) else datapath).append((file, number, text))

    wanted = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    if args.kind:
        wanted = {kind: args.count if kind == args.kind else 0 for kind in wanted}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    if args.first_id is not None:
        if args.first_id < next_id:
            parser.error(f"--first-id {args.first_id} is below M{next_id:02d}")
        next_id = args.first_id
    for kind, pool in (("control", control), ("datapath", datapath)):
        for file, number, text in shuffled(pool, args.seed)[: wanted[kind]]:
            unit = file.split("/")[1]
            rows.append({
                "id": f"M{next_id:02d}", "unit": unit, "class": kind, "file": file,
                "line": str(number), "old": text.strip(), "new": mutate(text).strip(),
                "test": args.test or UNIT_TESTS[unit],
            })
            next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
