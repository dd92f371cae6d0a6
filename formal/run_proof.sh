#!/usr/bin/env bash
# ============================================================================
# run_proof.sh : run one proof task and report its result line
# ============================================================================
# usage: run_proof.sh SBY_FILE TASK WORK_PREFIX
set -u

sby_file=$1
task=$2
prefix=$3
sby=${SBY:-sby}
unit=$(basename "$(dirname "$sby_file")")
# The proof tool keeps a status database in the folder named by the prefix;
# tasks of one file run side by side, so each task gets a folder of its own.
taskdir=${prefix}_${task}
workdir=$taskdir/proof_${task}

config=$($sby --dumpcfg "$sby_file" "$task" 2> /dev/null)
mode=$(awk '/^\[options\]/ { on = 1; next } /^\[/ { on = 0 } on && $1 == "mode" { print $2 }' <<< "$config")
depth=$(awk '/^\[options\]/ { on = 1; next } /^\[/ { on = 0 } on && $1 == "depth" { print $2 }' <<< "$config")
engine=$(awk '/^\[engines\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1, $2; exit }' <<< "$config")

case "$mode $engine" in
  "prove abc pdr") how="prove, abc pdr, unbounded" ;;
  "prove smtbmc"*) how="prove, k-induction, depth ${depth:-20}" ;;
  "bmc"*) how="bounded, depth ${depth:-20} only" ;;
  *) how="mode $mode, $engine" ;;
esac

start=$(date +%s)
rm -rf "$taskdir"
mkdir -p "$taskdir"
$sby -f --prefix "$taskdir/proof" "$sby_file" "$task" > "${taskdir}.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

result=$(awk 'NR == 1 { print $1 }' "$workdir/status" 2> /dev/null)
[ -n "$result" ] || result=ERROR
# only a finished proof passes; a bounded run passes only as bounded
if [ "$rc" -eq 0 ] && [ "$result" = PASS ]; then
  verdict=PASS
else
  verdict=FAIL
fi

printf '%s %s %s (%s): %s in %s s\n' "$verdict" "$unit" "$task" "$how" "$result" "$seconds" \
  | tee "${taskdir}.result"
[ "$verdict" = PASS ]
