#!/usr/bin/env bash
# ============================================================================
# report.sh : merge coverage runs and compare with the targets
# ============================================================================
# usage: report.sh DIR TARGET_PERCENT [KNOWN_ISSUE_REASON]
# DIR holds one coverage file per test run. A missing run, a merge error or
# an unparsed summary fails. A figure under the target fails unless a known
# issue reason is given, in which case it is reported as a known issue.
# Every cover point of cover_points.tsv must be hit or waived in
# cover_waivers.tsv with its reason.
set -u

dir=$1
target=$2
known=${3:-}

shopt -s nullglob
runs=("$dir"/runs/*.dat)
[ ${#runs[@]} -gt 0 ] || { echo "coverage: no coverage runs in $dir/runs"; exit 1; }

verilator_coverage --write "$dir/merged.dat" "${runs[@]}" > "$dir/merge.log" 2>&1 \
  || { cat "$dir/merge.log"; exit 1; }

rm -rf "$dir/annotated"
verilator_coverage --annotate "$dir/annotated" "$dir/merged.dat" > "$dir/summary.log" 2>&1 \
  || { cat "$dir/summary.log"; exit 1; }

status=0
for type in line branch; do
  summary=$(grep -E "^ *$type +: +[0-9.]+% +\( *[0-9]+/ *[0-9]+\)" "$dir/summary.log" | tail -n 1)
  [ -n "$summary" ] || { echo "coverage: no $type figure in the summary"; cat "$dir/summary.log"; exit 1; }
  covered=$(sed -E 's/.*\( *([0-9]+)\/ *([0-9]+)\).*/\1/' <<< "$summary")
  total=$(sed -E 's/.*\( *([0-9]+)\/ *([0-9]+)\).*/\2/' <<< "$summary")
  [ "$total" -gt 0 ] || { echo "coverage: no $type points"; exit 1; }
  percent=$(awk -v c="$covered" -v t="$total" 'BEGIN { printf "%.1f", 100 * c / t }')
  echo "coverage: $type $percent% ($covered of $total points, ${#runs[@]} runs), target $target%"
  if awk -v p="$percent" -v t="$target" 'BEGIN { exit !(p < t) }'; then
    if [ -n "$known" ]; then
      echo "KNOWN-ISSUE coverage $type under target:$known"
    else
      status=1
    fi
  fi
done

# cover points
here=$(dirname "$0")
"$here/cover_check.py" "$dir/merged.dat" "$here/cover_points.tsv" "$here/cover_waivers.tsv" "$here/cover_known_issues.tsv" \
  > "$dir/cover_points.log" 2>&1 || status=1
grep -v '^PASS' "$dir/cover_points.log"
exit $status
