#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run one test list through one simulator command
# ============================================================================
# usage: run_tests.sh LIST LOGDIR COMMAND
# COMMAND holds @TEST@ and @SEED@, which are replaced for every run.
# A list line is "name seed [seed ...] [known-issue: reason]".
set -u

list=$1
logdir=$2
template=$3
limit=${TEST_TIMEOUT:-900}

mkdir -p "$logdir"
passed=0
failed=0
known=0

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
    cmd=${template//@TEST@/$name}
    cmd=${cmd//@SEED@/$seed}
    log="$logdir/$name.$seed.log"
    timeout "$limit" bash -c "$cmd" > "$log" 2>&1
    rc=$?

    # the test's own closing line decides, together with the exit code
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
        echo "PASS $name seed $seed (listed as a known issue, now passes)"
        passed=$((passed + 1))
      else
        echo "KNOWN-ISSUE $name seed $seed (exit $rc, ${closing:-no closing line}):$reason"
        known=$((known + 1))
      fi
    elif [ "$verdict" = pass ]; then
      echo "PASS $name seed $seed: $closing"
      passed=$((passed + 1))
    else
      echo "FAIL $name seed $seed (exit $rc, ${closing:-no closing line}), log $log"
      tail -n 20 "$log" | sed 's/^/    /'
      failed=$((failed + 1))
    fi
  done
done < "$list"

echo "$passed $failed $known" > "$logdir/summary"
echo "$(basename "$logdir"): $passed passed, $failed failed"
[ "$known" -eq 0 ] || echo "$(basename "$logdir"): $known known issues ran and failed as listed"
[ "$failed" -eq 0 ]
