#!/usr/bin/env bash
# ============================================================================
# run_checks.sh : lint, elab, formal, mutants, test and coverage side by side
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."

# Every step writes its own log, which is shown whole once the steps are done. The mutant
# rows run beside the proofs, and are reported after them, because a row proved equivalent
# counts only once its proofs have passed. Coverage merges the runs of make test, so it
# comes last.
build=${BUILD:-build}
logs=$build/ci
rm -rf "$logs"
mkdir -p "$logs"

# The top bench's Verilator build and runs and the two longest proofs are the longest
# chains, so they keep the normal priority. The team simulator's lists, the other proofs
# and the mutant rows run at a lower one and fill the cores beside them.
declare -A pids

# wall and CPU time of one command, the CPU time summed over all its processes
timed() {
  local name=$1 status wall user system
  shift
  local TIMEFORMAT='%0R %0U %0S'
  { time "$@" 2>&3 3>&-; } 3>&2 2> "$logs/$name.times"
  status=$?
  read -r wall user system < "$logs/$name.times"
  echo "$name: $wall s wall, $((user + system)) s CPU" > "$logs/$name.time"
  echo "$((user + system))" > "$logs/$name.cpu"
  return $status
}

step() {
  local name=$1 priority=$2
  shift 2
  (
    timed "$name" nice -n "$priority" make --no-print-directory BUILD="$build" "$@" > "$logs/$name.log" 2>&1
  ) &
  pids[$name]=$!
}

step test 0 test
step lint 0 -j 2 lint
step elab 0 elab
step formal 0 formal
step mutants-run 5 mutants-run

status=0
failed=()
for name in test lint elab formal mutants-run; do
  wait "${pids[$name]}" || { status=1; failed+=("$name"); }
done
timed mutants make --no-print-directory BUILD="$build" mutants-report > "$logs/mutants.log" 2>&1 \
  || { status=1; failed+=(mutants); }
timed coverage make --no-print-directory BUILD="$build" coverage > "$logs/coverage.log" 2>&1 \
  || { status=1; failed+=(coverage); }

for name in lint elab formal mutants-run mutants test coverage; do
  echo "=== $name"
  cat "$logs/$name.log"
done
echo "=== wall and CPU time of each step"
for name in lint elab formal mutants-run mutants test coverage; do
  cat "$logs/$name.time" 2> /dev/null || echo "$name: no time"
done
echo "total: $SECONDS s wall, $(cat "$logs"/*.cpu 2> /dev/null | awk '{ s += $1 } END { print s + 0 }') s CPU"
[ "$status" -eq 0 ] || echo "failed steps: ${failed[*]}"
exit "$status"
