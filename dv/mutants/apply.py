#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one drawn mutant line to a file
# ============================================================================
# usage: apply.py FILE LINE OLD NEW OUT
# These are deliberate test bugs, written only to copies.
import sys

path, number, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")

# the drawn text must still stand, at its line or at exactly one other line
hits = [i for i, text in enumerate(lines) if text.strip(" \t") == old]
at = number - 1
if at not in hits:
    if len(hits) != 1:
        sys.exit(f"{path}:{number} no longer holds the drawn text")
    at = hits[0]

lines[at] = lines[at].replace(old, new, 1)
open(out, "w").write("\n".join(lines))
print(at + 1)
