#!/usr/bin/env bash
# Runs the proofs and prints one line for each: ./run.sh BUILD_DIR PROOF...
# Every task must end in PASS. A failure, an error, a time-out or an
# undecided proof fails the run.
set -uo pipefail

out=${1:?usage: run.sh BUILD_DIR PROOF...}
shift
jobs=${FORMAL_JOBS:-2}
status=0

mkdir -p "$out"
for proof in "$@"; do
  sby_file=dv/formal/$proof.sby
  if [[ ! -f $sby_file ]]; then
    echo "FAIL   $proof: no file $sby_file"
    status=1
    continue
  fi
  sby -f -j "$jobs" "$sby_file" --prefix "$out/$proof" > "$out/$proof.log" 2>&1
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z0-9_][a-z0-9_]*$/p}' "$sby_file")
  for task in $tasks; do
    dir=$out/${proof}_$task
    result=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
    cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$/\1/p' "$dir/logfile.txt" 2>/dev/null)
    what=$(sed -n "s/^# $task: //p" "$sby_file")
    [[ $result == PASS ]] || status=1
    printf '%-6s %s.%s, %s, %s s CPU\n' "$result" "$proof" "$task" "${what:-no description}" "${cpu:-?}"
  done
done
exit $status
