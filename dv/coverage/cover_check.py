#!/usr/bin/env python3
# ============================================================================
# cover_check.py : compare merged cover points with the test plan's list
# ============================================================================
"""usage: cover_check.py MERGED_DAT POINTS_TSV WAIVERS_TSV KNOWN_TSV

Exits 1 when a listed point is missing from the data, a point in the data is
not listed, a line of the data or of a list cannot be parsed, or a listed
point has no hit, no waiver and no known-issue reason. A known issue is a
reachable point that no test reaches on this revision.
"""

import re
import sys
from collections import OrderedDict

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01']*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_table(path, columns):
    """Rows of a tab-separated list with a header line and # comments."""
    rows = OrderedDict()
    with open(path) as table:
        lines = [line.rstrip("\n") for line in table if line.strip() and not line.startswith("#")]
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != columns or not fields[0]:
            sys.exit(f"coverage: unparsed line in {path}: {line}")
        rows[fields[0]] = fields[1]
    return rows


def main():
    merged, points_path, waivers_path, known_path = sys.argv[1:5]
    points = read_table(points_path, 2)
    waivers = read_table(waivers_path, 2)
    known = read_table(known_path, 2)
    status = 0

    hits = {}
    with open(merged) as data:
        for line in data:
            line = line.rstrip("\n")
            if not line.startswith("C "):
                continue
            record = RECORD.match(line)
            if not record:
                print(f"coverage: unparsed coverage line: {line!r}")
                status = 1
                continue
            fields = dict(FIELD.findall(record.group(1)))
            if fields.get("t") != "user":
                continue
            name = fields.get("o", "")
            hits[name] = hits.get(name, 0) + int(record.group(2))

    for name in list(waivers) + list(known):
        if name not in points:
            print(f"coverage: waiver or known issue for a point that is not listed: {name}")
            status = 1

    hit = 0
    waived = 0
    missed = 0
    for name, test in points.items():
        if name not in hits:
            print(f"FAIL cover point {name} ({test}): not in the coverage data")
            status = 1
        elif hits[name] > 0:
            hit += 1
            note = " (waived, but hit: the waiver should go)" if name in waivers else ""
            note += " (listed as a known issue, but hit: the listing should go)" if name in known else ""
            print(f"PASS cover point {name} ({test}): {hits[name]} hits{note}")
        elif name in waivers:
            waived += 1
            print(f"WAIVED cover point {name}: {waivers[name]}")
        elif name in known:
            missed += 1
            print(f"KNOWN-ISSUE cover point {name} ({test}): not hit: {known[name]}")
        else:
            print(f"FAIL cover point {name} ({test}): not hit")
            status = 1

    for name in sorted(set(hits) - set(points)):
        print(f"FAIL cover point {name}: in the coverage data but not in {points_path}")
        status = 1

    print(f"coverage: cover points {hit} of {len(points)} hit, {waived} waived, {missed} not hit and listed as known issues")
    if not points:
        print("coverage: no cover points listed")
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
