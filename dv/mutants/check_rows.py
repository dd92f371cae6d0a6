#!/usr/bin/env python3
# ============================================================================
# check_rows.py : check that every mutant row still names its line
# ============================================================================
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[2]
table = root / "dv/mutants/mutants.tsv"

bad = 0
rows = 0
for number, text in enumerate(table.read_text().splitlines(), start=1):
    if number == 1 or not text:
        continue
    fields = text.split("\t")
    if len(fields) != 8:
        print(f"mutants.tsv:{number}: {len(fields)} fields, expected 8")
        bad += 1
        continue
    rows += 1
    ident, _, _, file, line, old, new, _ = fields
    path = root / file
    if not path.is_file():
        print(f"{ident}: {file} not found")
        bad += 1
        continue
    lines = path.read_text().split("\n")
    at = int(line)
    if at < 1 or at > len(lines) or lines[at - 1].strip(" \t") != old:
        hits = [i + 1 for i, t in enumerate(lines) if t.strip(" \t") == old]
        print(f"{ident}: {file}:{at} does not hold the old text (found at {hits or 'no line'})")
        bad += 1
        continue
    if old == new or old not in lines[at - 1]:
        print(f"{ident}: the new text does not change {file}:{at}")
        bad += 1

print(f"{rows} rows, {bad} not matching")
sys.exit(1 if bad or rows == 0 else 0)
