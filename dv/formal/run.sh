#!/usr/bin/env bash
# Runs the proofs and prints one line for each: ./run.sh BUILD_DIR PROOF...
# Every task must end in PASS. A failure, an error, a time-out or an
# undecided proof fails the run. A task listed in known_failures.txt may
# end in FAIL (a counterexample) without failing the run, and is printed as
# KNOWN; any other result of it still fails the run.
set -uo pipefail

out=${1:?usage: run.sh BUILD_DIR PROOF...}
shift
jobs=${FORMAL_JOBS:-2}
known=dv/formal/known_failures.txt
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
    if [[ $result == FAIL ]] && grep -q "^$proof\.$task " "$known" 2>/dev/null; then
      result=KNOWN
    elif [[ $result != PASS ]]; then
      status=1
    fi
    printf '%-6s %s.%s, %s, %s s CPU\n' "$result" "$proof" "$task" "${what:-no description}" "${cpu:-?}"
  done
done
exit $status
