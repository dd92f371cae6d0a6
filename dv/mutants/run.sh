#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run the test that should catch it
# ============================================================================
# usage: run.sh UNIT [UNIT ...]    runs the rows of those units
# These are deliberate test bugs, applied only to copies under the build folder.
# A mutant is killed when its test fails, by a check, an assertion or the
# test's cycle watchdog. A build error or a wall-clock time-out is no kill.
# MUTANT_STEP=run only runs the rows, MUTANT_STEP=report only reports the
# results of an earlier run; the default does both.
set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
work=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-900}
parallel=${MUTANT_JOBS:-4}
step=${MUTANT_STEP:-all}
units=" $* "

[ -f "$table" ] || { echo "no mutant table"; exit 1; }
case "$step" in
  all|run) rm -rf "$work" ;;
  report) ;;
  *) echo "unknown MUTANT_STEP $step"; exit 1 ;;
esac
mkdir -p "$work"

# Every copy compiles the same Verilator run-time library, so the rows share a compiler
# cache where ccache is installed; without it they compile it each time.
if command -v ccache > /dev/null; then
  case "$work" in
    /*) export CCACHE_DIR=$work/ccache ;;
    *) export CCACHE_DIR=$PWD/$work/ccache ;;
  esac
  export OBJCACHE=ccache CCACHE_NOHASHDIR=true
fi

bench_top() {
  awk -v b="$1" '$0 ~ "call bench,"b"," {split($0, f, ","); print f[4]}' dv/benches.mk
}

# one mutant: copy, apply, build, run; the verdict goes to $work/$id.result
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$work/$id"
  local bench=${test%%:*}
  local name=${test#*:}
  local top
  top=$(bench_top "$bench")
  mkdir -p "$copy"
  # the copy leaves out every build folder, also one named by BUILD
  tar --exclude=./build --exclude="./${BUILD:-build}" --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # the drawn text must still stand, at its line or at exactly one other line
  local at
  if ! at=$(dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" "$copy/$file" 2> /dev/null); then
    echo "gone $file:$line no longer holds the drawn text" > "$work/$id.result"
    return
  fi

  # A row's build takes far longer than its run, so the copy is compiled without
  # optimization.
  if ! make -C "$copy" --no-print-directory BUILD=build JOBS=2 VL_OPT="-CFLAGS -O0" "build/vl/$bench/V$top" \
      > "$copy/build.log" 2>&1; then
    echo "broken does not build" > "$work/$id.result"
    return
  fi
  timeout "$limit" "$copy/build/vl/$bench/V$top" +TEST="$name" +verilator+seed+1 \
    +verilator+rand+reset+2 > "$copy/run.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "survived wall-clock time-out, not a kill" > "$work/$id.result"
  elif [ "$rc" -ne 0 ] || grep -Eq '[0-9]+ passed, [1-9][0-9]* failed' "$copy/run.log"; then
    echo "killed by $test" > "$work/$id.result"
    rm -rf "$copy/build"
  else
    echo "survived $test ($file:$at: $old -> $new)" > "$work/$id.result"
  fi
}

ids=()
rows=()
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  [[ $units == *" $unit "* ]] || continue
  ids+=("$id")
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done < "$table"

# The first row of each bench goes first and fills the compiler cache for the others.
order=()
declare -A seen picked
for i in "${!rows[@]}"; do
  bench=${rows[$i]##*$'\t'}
  bench=${bench%%:*}
  [ -n "${seen[$bench]:-}" ] || { order+=("$i"); seen[$bench]=1; picked[$i]=1; }
done
for i in "${!rows[@]}"; do
  [ -n "${picked[$i]:-}" ] || order+=("$i")
done

if [ "$step" != report ]; then
  for i in "${order[@]}"; do
    IFS=$'\t' read -r id file line old new test <<< "${rows[$i]}"
    {
      TIMEFORMAT='%0R %0U %0S'
      { time run_one "$id" "$file" "$line" "$old" "$new" "$test"; } 2> "$work/$id.time"
    } &
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
      wait -n
    done
  done
  wait
fi

# wall and CPU time of the rows
cpu=0
longest=""
longest_wall=-1
for id in "${ids[@]}"; do
  read -r wall user system < <(tail -n 1 "$work/$id.time" 2> /dev/null) && [ -n "$system" ] || continue
  cpu=$((cpu + user + system))
  [ "$wall" -le "$longest_wall" ] || { longest_wall=$wall; longest=$id; }
done
[ "$step" = report ] || echo "mutants: ${#ids[@]} rows run, $cpu s of CPU time, longest $longest ($longest_wall s)"

if [ "$step" = run ]; then
  echo "mutants: results in $work"
  exit 0
fi

# A survivor proved equivalent names its proofs in waivers.tsv, and counts
# only if each of them passed in the last make formal of this build.
proofs_passed() {
  local lines=${BUILD:-build}/formal/results/proofs.lines
  local proof
  local count=0
  [ -f "$lines" ] || return 1
  while read -r proof; do
    [ -n "$proof" ] || continue
    grep -q "^PASS $proof " "$lines" || return 1
    count=$((count + 1))
  done < <(sed -E 's/^equivalent, proved by make formal: ([^;]*);.*/\1/' <<< "$1" | tr ',' '\n' |
           sed -E 's/^ +| +$//g')
  [ "$count" -gt 0 ]
}

killed=0
survived=0
waived=0
proved=0
broken=0
for id in "${ids[@]}"; do
  result=$(cat "$work/$id.result" 2>/dev/null || echo "survived no result")
  reason=""
  if [ -f "$waivers" ]; then
    reason=$(grep "^$id"$'\t' "$waivers" | cut -f2)
  fi
  case "$result" in
    killed*) killed=$((killed + 1)) ;;
    gone*|broken*) broken=$((broken + 1)) ;;
    *)
      if [[ $reason == "equivalent, proved by make formal: "* ]]; then
        if proofs_passed "$reason"; then
          result="proved: $reason"
          proved=$((proved + 1))
        else
          result="$result, and its proofs have not passed in this build's make formal"
          survived=$((survived + 1))
        fi
      elif [ -n "$reason" ]; then
        result="waived: $reason"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
  echo "$id $result"
done

echo "mutants waived: $waived, proved equivalent: $proved, not built or line gone: $broken"
echo "mutants: $killed passed, $survived failed"
[ "$waived" -le 2 ] || { echo "more than two waivers"; exit 1; }
# a row that does not build or whose line is gone must leave the table, so it fails the run until then
[ "$broken" -eq 0 ] || { echo "rows that did not run must be removed from the table"; exit 1; }
[ "$killed" -gt 0 ] || { echo "no mutant ran"; exit 1; }
[ "$survived" -eq 0 ]
