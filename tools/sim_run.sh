#!/usr/bin/env bash
# One simulation run through poppy's batch mode, which builds a run in about
# half the CPU time of `poppy sim`. Takes the words of `poppy sim`; the
# plusargs (+name=value) become the run's row. Prints the run's output and
# exits with its status.
set -u
work=$(mktemp -d "${TMPDIR:-/tmp}/csw_sim.XXXXXX")
trap 'rm -rf "$work"' EXIT

words=()
plusargs=()
for word in "$@"; do
  case "$word" in
    +*) plusargs+=("$word") ;;
    *) words+=("$word") ;;
  esac
done
echo "${plusargs[*]}" > "$work/rows.txt"

poppy batch --plain --calls-out "${words[@]}" --lanes "$work/rows.txt" --out "$work/out" -j 1 \
  > "$work/batch.log" 2>&1
cat "$work/out/rows/0/stdout" "$work/out/rows/0/stderr" 2>/dev/null

status=$(sed -n 's/^0 V EXIT status=\([0-9][0-9]*\)$/\1/p' "$work/out/records.txt" 2>/dev/null)
if [ -z "$status" ]; then
  cat "$work/batch.log"
  echo "sim_run.sh: poppy gave no exit status for the run" >&2
  exit 1
fi
exit "$status"
