#!/usr/bin/env bash
# Several runs of one testbench through poppy's batch mode, which builds the
# testbench once for all of them unless a random start state is drawn.
# usage: sim_batch.sh ROWS OUT_DIR JOBS TIMEOUT WORDS...
# ROWS holds a run a line, a label and then its plusargs; WORDS are the words
# of `poppy sim` without plusargs. A run's output goes to OUT_DIR/LABEL.log
# and its exit status to OUT_DIR/LABEL.rc, 124 when it ran past TIMEOUT
# seconds and 99 when poppy reports no status.
set -u
rows=$1
out=$2
jobs=$3
limit=$4
shift 4
work=$(mktemp -d "${TMPDIR:-/tmp}/csw_sim.XXXXXX")
trap 'rm -rf "$work"' EXIT
mkdir -p "$out"

mapfile -t labels < <(awk 'NF { print $1 }' "$rows")
awk 'NF { $1 = ""; sub(/^ /, ""); print }' "$rows" > "$work/lanes.txt"
poppy batch --plain --calls-out "$@" --lanes "$work/lanes.txt" --out "$work/out" \
  -j "$jobs" --timeout "$limit" > "$work/batch.log" 2>&1

for row in "${!labels[@]}"; do
  label=${labels[$row]}
  cat "$work/out/rows/$row/stdout" "$work/out/rows/$row/stderr" > "$out/$label.log" 2>/dev/null
  record=$(awk -v row="$row" '$1 == row { $1 = ""; print }' "$work/out/records.txt" 2>/dev/null)
  case "$record" in
    *"EXIT status="*) status=${record##*status=} ;;
    *timeout*) status=124 ;;
    *)
      status=99
      cat "$work/batch.log" >> "$out/$label.log"
      ;;
  esac
  echo "$status" > "$out/$label.rc"
done
