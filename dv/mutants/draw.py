#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines with shuf and add them to the table
# ============================================================================
"""Draws one-line RTL faults and appends them to mutants.tsv.

Candidate lines are drawn once with shuf, per unit in proportion to its
logic lines, half of them from control logic. Each drawn line gets the first
operator of the fixed list that applies to it, starting at a position chosen
by shuf. Rows already in the table are never redrawn or changed.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-ge", r"(?<![<])<(?![<=])", ">="),
    ("gt-le", r"(?<![->])>(?![>=])", "<="),
    ("plus-minus", r"(?<=\w) \+ (?=\w)", " - "),
    ("minus-plus", r"(?<=\w) - (?=\w)", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("bit-and-or", r"(?<=\w) & (?=[\w(~])", " | "),
    ("bit-or-and", r"(?<=\w) \| (?=[\w(~])", " & "),
]

DATA_WORDS = re.compile(
    r"data|poison|strb|addr|line|tag|color|name|rrpv|sharer|owner|part|"
    r"syndrome|check|word|payload|page|row_d|entry_d|rec", re.I)
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|"
                  r"input|output|logic\s|\)|\(|assert|cover|assume|end|begin|else\s*$)")


def shuf(items, seed):
    """Order items with shuf, whose random source is fixed by the seed."""
    source = f"/tmp/tsp_mutant_seed_{seed}"
    Path(source).write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", f"--random-source={source}"],
                         input="\n".join(items) + "\n", capture_output=True,
                         text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def candidates(path):
    """Logic lines of a file, each with its kind."""
    rows = []
    in_assert = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if "`TSP_" in text or "assert property" in text:
            in_assert = True
        if in_assert:
            if text.rstrip().endswith(")") or text.rstrip().endswith(";"):
                in_assert = False
            continue
        if not text.strip() or SKIP.match(text):
            continue
        # loop bounds and reset branches give faults that only break the build or the reset
        if re.search(r"\bfor\s*\(|rst_n", text):
            continue
        if not any(re.search(op[1], text) for op in OPERATORS):
            continue
        kind = "data" if DATA_WORDS.search(text) else "control"
        rows.append((number, text, kind))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True,
                        help="NAME=TEST=FILE[,FILE...]")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=384)
    parser.add_argument("--per-unit", type=int, default=0,
                        help="draw this many rows from every unit instead of --count shares")
    parser.add_argument("--first-id", type=int, default=0,
                        help="number of the first new row (default: one past the highest)")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    taken = {(row[3], row[4]) for row in existing}
    used = {int(row[0][1:]) for row in existing}
    next_id = args.first_id or max(used, default=0) + 1

    units = []
    for spec in args.unit:
        name, test, files = spec.split("=", 2)
        pool = []
        for file in files.split(","):
            for number, text, kind in candidates(Path(file)):
                if (file, str(number)) not in taken:
                    pool.append((file, number, text, kind))
        units.append((name, test, pool))

    rows = []
    if args.per_unit:
        for name, test, pool in units:
            rows += draw_unit(name, test, pool, args.per_unit, args.seed)
        write_rows(existing, rows, next_id)
        return

    for kind, want in (("control", args.count - args.count // 2), ("data", args.count // 2)):
        sizes = [sum(1 for *_, k in pool if k == kind) for _, _, pool in units]
        total = sum(sizes)
        if total == 0:
            sys.exit(f"no {kind} candidate lines")
        # largest remainder, so the shares add up to exactly the count wanted
        exact = [want * size / total for size in sizes]
        shares = [int(x) for x in exact]
        order = sorted(range(len(units)), key=lambda i: exact[i] - shares[i], reverse=True)
        for i in order[:want - sum(shares)]:
            shares[i] += 1
        for (name, test, pool), share in zip(units, shares):
            keys = [f"{f}:{n}" for f, n, _, k in pool if k == kind]
            for key in shuf(keys, args.seed)[:share]:
                rows.append(make_row(name, test, pool, kind, key, args.seed))

    write_rows(existing, rows, next_id)


def make_row(name, test, pool, kind, key, seed):
    """One fault on a drawn line, from the first operator that applies."""
    file, number = key.rsplit(":", 1)
    text = next(t for f, n, t, _ in pool if f == file and n == int(number))
    ops = [op for op in OPERATORS if re.search(op[1], text)]
    start = int(shuf([str(i) for i in range(len(ops))], seed + int(number))[0])
    op = ops[start]
    new_text = re.sub(op[1], op[2], text, count=1)
    return [name, kind, file, number, text.strip(), new_text.strip(), test]


def draw_unit(name, test, pool, count, seed):
    """A fixed number of rows from one unit, half of them control lines.

    A unit with too few lines of one kind gives the rest of its rows from the
    other kind, so that every unit gets its rows.
    """
    keys = {kind: shuf([f"{f}:{n}" for f, n, _, k in pool if k == kind], seed)
            for kind in ("control", "data")}
    want = {"control": count - count // 2, "data": count // 2}
    for kind, other in (("data", "control"), ("control", "data")):
        short = max(0, want[kind] - len(keys[kind]))
        want[kind] -= short
        want[other] += short
    rows = []
    for kind in ("control", "data"):
        for key in keys[kind][:want[kind]]:
            rows.append(make_row(name, test, pool, kind, key, seed))
    return rows


def write_rows(existing, rows, next_id):
    """Append the new rows, numbered from next_id."""
    with TABLE.open("a") as table:
        if not existing:
            table.write("\t".join(HEADER) + "\n")
        for row in rows:
            table.write("\t".join([f"M{next_id:02d}"] + row) + "\n")
            next_id += 1
    print(f"added {len(rows)} rows to {TABLE.name}")


if __name__ == "__main__":
    main()
