#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to mutants.tsv.

Rows are only ever added. A draw takes lines that are not yet in the table, half of them from control logic,
and gives each the first operator of OPERATORS that applies to it.
"""

import argparse
import csv
import random
import re
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"\bif \(!", "if ("),
    (r"\+ 1'b1", "- 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|enable|pending|sel)\b|_state|_valid|_en\b")


def candidates(units):
    rows = []
    for unit, folder in units.items():
        for path in sorted((REPO / "rtl").glob(folder)):
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_assert = True
                if in_assert:
                    if stripped.startswith("`endif"):
                        in_assert = False
                    continue
                if not stripped or stripped.startswith("//"):
                    continue
                if re.match(r"(input|output|localparam|parameter|typedef|import|module|`)", stripped):
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, stripped):
                        new = re.sub(pattern, replacement, text, count=1)
                        kind = "control" if CONTROL.search(stripped) else "data"
                        rows.append((unit, str(path.relative_to(REPO)), number, kind, text, new))
                        break
    return rows


def shuf(lines, count, seed):
    # a repeated byte pattern is a poor random source for shuf, so the bytes come from a seeded generator
    source = random.Random(seed).randbytes(1 << 20)
    seed_file = REPO / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True, help="unit=glob=test, the glob under rtl/, e.g. mapper=mapper/*.sv=dv/unit/test_mapper.py")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="20261220")
    args = parser.parse_args()

    units = {}
    tests = {}
    for spec in args.unit:
        unit, folder, test = spec.split("=")
        units[unit] = folder
        tests[unit] = test

    existing = []
    if TABLE.exists():
        with TABLE.open() as fh:
            existing = list(csv.DictReader(fh, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    pool = [row for row in candidates(units) if (row[1], str(row[2])) not in taken]
    control = [f"{i}" for i, row in enumerate(pool) if row[3] == "control"]
    data = [f"{i}" for i, row in enumerate(pool) if row[3] == "data"]
    half = args.count // 2
    picked = shuf(control, half, args.seed + "-control") + shuf(data, args.count - half, args.seed + "-data")

    next_id = 1 + max([int(row["id"]) for row in existing] or [0])
    with TABLE.open("a", newline="") as fh:
        writer = csv.DictWriter(fh, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            writer.writeheader()
        for index in picked:
            unit, file, number, kind, old, new = pool[int(index)]
            writer.writerow({"id": next_id, "unit": unit, "file": file, "line": number, "kind": kind,
                             "old": old.strip(), "new": new.strip(), "test": tests[unit]})
            next_id += 1


if __name__ == "__main__":
    main()
