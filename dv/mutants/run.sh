#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run the test that should catch it
# ============================================================================
# usage: run.sh UNIT [UNIT ...]    runs the rows of those units
# A mutant is killed when its test fails, by a check, an assertion or the
# test's cycle watchdog. A build error or a wall-clock time-out is no kill.
set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
work=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-600}
units=" $* "

[ -f "$table" ] || { echo "no mutant table"; exit 1; }
mkdir -p "$work"

killed=0
survived=0
waived=0
broken=0

while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  [[ $units == *" $unit "* ]] || continue

  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv Makefile tools "$copy"/
  [ -d model ] && cp -r model "$copy"/

  # the line must still hold the drawn text
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//')
  if [ "$current" != "$old" ]; then
    echo "$id: line $file:$line changed since the draw"
    broken=$((broken + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
EOF

  bench=${test%%:*}
  name=${test#*:}
  if ! make -C "$copy" --no-print-directory BUILD=build "build/vl/$bench/V$(awk -v b="$bench" \
      '$0 ~ "call bench,"b"," {split($0, f, ","); print f[4]}' dv/benches.mk)" > "$copy/build.log" 2>&1; then
    echo "$id: does not build"
    broken=$((broken + 1))
    continue
  fi
  top=$(awk -v b="$bench" '$0 ~ "call bench,"b"," {split($0, f, ","); print f[4]}' dv/benches.mk)
  timeout "$limit" "$copy/build/vl/$bench/V$top" +TEST="$name" +verilator+seed+1 \
    +verilator+rand+reset+2 > "$copy/run.log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "$id: wall-clock time-out, not a kill"
    result=survived
  elif [ "$rc" -ne 0 ] || grep -Eq '[0-9]+ passed, [1-9][0-9]* failed' "$copy/run.log"; then
    result=killed
  else
    result=survived
  fi

  if [ "$result" = killed ]; then
    echo "$id killed by $test"
    killed=$((killed + 1))
  elif [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    echo "$id survived, waived: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
    waived=$((waived + 1))
  else
    echo "$id SURVIVED $test ($file:$line: $old -> $new)"
    survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $killed passed, $survived failed"
echo "mutants waived: $waived, not built or line gone: $broken"
[ "$waived" -le 2 ] || { echo "more than two waivers"; exit 1; }
[ "$survived" -eq 0 ]
