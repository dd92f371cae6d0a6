#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run one test list through one simulator command
# ============================================================================
# usage: run_tests.sh LIST LOGDIR COMMAND
# COMMAND holds @TEST@ and @SEED@, which are replaced for every run, and may hold
# @SLOT@, which is replaced by the number of the run slot (0 to LIST_JOBS-1).
# No two runs at the same time share a slot.
# A list line is "name seed [seed ...] [known-issue: reason]".
# LIST_JOBS runs that many tests of the list side by side (default 1).
set -u

list=$1
logdir=$2
template=$3
limit=${TEST_TIMEOUT:-1800}
jobs=${LIST_JOBS:-1}
[ "$jobs" -ge 1 ] 2> /dev/null || jobs=1

mkdir -p "$logdir"
passed=0
failed=0
known=0

# one run: its verdict line goes to LOG.verdict
run_one() {
  local name=$1 seed=$2 reason=$3 slot=$4
  local cmd=${template//@TEST@/$name}
  cmd=${cmd//@SEED@/$seed}
  cmd=${cmd//@SLOT@/$slot}
  local log="$logdir/$name.$seed.log"
  local TIMEFORMAT='%0R %0U %0S'
  { time timeout "$limit" bash -c "$cmd" > "$log" 2>&1; } 2> "$log.time"
  local rc=$?
  local wall user system
  read -r wall user system < "$log.time"

  # the test's own closing line decides, together with the exit code
  local closing bad good verdict
  closing=$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  bad=$(sed -E 's/.* passed, ([0-9]+) failed.*/\1/' <<< "$closing")
  good=$(sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed.*/\2/' <<< "$closing")
  if [ "$rc" -eq 0 ] && [ -n "$closing" ] && [ "$bad" = "0" ] && [ "$good" != "0" ]; then
    verdict=pass
  else
    verdict=fail
  fi

  if [ -n "$reason" ]; then
    if [ "$verdict" = pass ]; then
      echo "PASS $name seed $seed (listed as a known issue, now passes), $wall s"
    else
      echo "KNOWN-ISSUE $name seed $seed (exit $rc, ${closing:-no closing line}, $wall s):$reason"
    fi
  elif [ "$verdict" = pass ]; then
    echo "PASS $name seed $seed: $closing, $wall s"
  else
    echo "FAIL $name seed $seed (exit $rc, ${closing:-no closing line}, $wall s), log $log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi > "$log.verdict"
}

# run slots, handed out through a pipe and given back when a run ends
slots=$(mktemp -u)
mkfifo "$slots"
exec 3<> "$slots"
rm -f "$slots"
for ((slot = 0; slot < jobs; slot++)); do
  echo "$slot" >&3
done

# runs in list order, with their known-issue reasons
runs=()
reasons=()
while IFS= read -r entry || [ -n "$entry" ]; do
  case "$entry" in ''|'#'*) continue ;; esac

  reason=""
  if [[ $entry == *"known-issue:"* ]]; then
    reason=${entry#*known-issue:}
    entry=${entry%%known-issue:*}
  fi
  read -r name seeds <<< "$entry"
  if [ -z "${seeds:-}" ]; then
    echo "FAIL $name: no seed in $list"
    failed=$((failed + 1))
    continue
  fi

  for seed in $seeds; do
    rm -f "$logdir/$name.$seed.log.verdict" "$logdir/$name.$seed.log.time"
    runs+=("$name $seed")
    reasons+=("$reason")
  done
done < "$list"

# a list that names no run has failed
if [ ${#runs[@]} -eq 0 ]; then
  echo "FAIL $list: no runs"
  failed=$((failed + 1))
fi

# The tests named in LIST_FIRST start first, in that order, because they take longest.
order=()
declare -A queued
for first in ${LIST_FIRST:-} "${runs[@]%% *}"; do
  for i in "${!runs[@]}"; do
    if [ "${runs[$i]%% *}" = "$first" ] && [ -z "${queued[$i]:-}" ]; then
      order+=("$i")
      queued[$i]=1
    fi
  done
done

for i in "${order[@]}"; do
  read -r name seed <<< "${runs[$i]}"
  read -r slot <&3
  { run_one "$name" "$seed" "${reasons[$i]}" "$slot"; echo "$slot" >&3; } &
done
wait
exec 3>&-

# verdicts in list order; a run that left none has failed
cpu=0
longest=""
longest_wall=-1
for run in "${runs[@]}"; do
  read -r name seed <<< "$run"
  verdict="$logdir/$name.$seed.log.verdict"
  if [ ! -s "$verdict" ]; then
    echo "FAIL $name.$seed: no verdict"
    failed=$((failed + 1))
    continue
  fi
  cat "$verdict"
  case "$(head -n 1 "$verdict")" in
    PASS*) passed=$((passed + 1)) ;;
    KNOWN-ISSUE*) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  if read -r wall user system < "$logdir/$name.$seed.log.time" 2> /dev/null; then
    cpu=$((cpu + user + system))
    [ "$wall" -le "$longest_wall" ] || { longest_wall=$wall; longest="$name seed $seed"; }
  fi
done

echo "$passed $failed $known $cpu" > "$logdir/summary"
echo "$(basename "$logdir"): $passed passed, $failed failed"
echo "$(basename "$logdir"): ${#runs[@]} runs, $cpu s of CPU time, longest $longest ($longest_wall s)"
[ "$known" -eq 0 ] || echo "$(basename "$logdir"): $known known issues ran and failed as listed"
[ "$failed" -eq 0 ]
