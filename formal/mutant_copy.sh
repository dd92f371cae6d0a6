#!/usr/bin/env bash
# ============================================================================
# mutant_copy.sh : write one mutant of the table as a renamed module copy
# ============================================================================
# usage: mutant_copy.sh ID OUT
# The copy's module takes the suffix _<id> in lower case, so that a proof can
# read it beside the product. These are deliberate test bugs, written only to
# the build folder.
set -eu
cd "$(dirname "$0")/.."

id=$1
out=$2
table=dv/mutants/mutants.tsv

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "mutant $id is not in the table" >&2; exit 1; }
IFS=$'\t' read -r _ _ _ file line old new _ <<< "$row"
module=$(basename "$file" .sv)
suffix=$(tr '[:upper:]' '[:lower:]' <<< "$id")

mkdir -p "$(dirname "$out")"
python3 - "$file" "$line" "$old" "$new" "$module" "${module}_$suffix" "$out.tmp" <<'PY'
import re
import sys

path, number, old, new, module, renamed, out = sys.argv[1:]
lines = open(path).read().split("\n")

# the drawn text must stand at its line, or at exactly one other line, as run.sh finds it
hits = [i for i, text in enumerate(lines) if text.strip() == old]
at = int(number) - 1
if at not in hits:
    if len(hits) != 1:
        sys.exit(f"{path}:{number} no longer holds the drawn text")
    at = hits[0]
lines[at] = lines[at].replace(old, new, 1)

text = "\n".join(lines)
text, count = re.subn(rf"^module\s+{module}\b", f"module {renamed}", text, flags=re.M)
if count != 1:
    sys.exit(f"{path} does not declare module {module} once")
open(out, "w").write(text)
PY
mv "$out.tmp" "$out"
