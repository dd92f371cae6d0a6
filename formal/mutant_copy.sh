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
dv/mutants/apply.py "$file" "$line" "$old" "$new" "$out.tmp" > /dev/null
python3 - "$module" "${module}_$suffix" "$out.tmp" <<'PY'
import re
import sys

module, renamed, path = sys.argv[1:]
text = open(path).read()
text, count = re.subn(rf"^module\s+{module}\b", f"module {renamed}", text, flags=re.M)
if count != 1:
    sys.exit(f"{path} does not declare module {module} once")
open(path, "w").write(text)
PY
mv "$out.tmp" "$out"
