#!/usr/bin/env bash
# Runs the top-level test list on its fixed seeds in each build.
# usage: run_tests.sh OUT_DIR JOBS BUILD...
# The command of one run comes from DV_RUN_<build>_<start>, in which @TEST@,
# @SEED@ and @LABEL@ stand for the test name, seed and run label. A test's
# first line in the list runs under its own name, and each later line of the
# same test, on another seed, under TEST.SEED, which is also the name that
# known_failures.txt gives it. DV_LIST_<build> names the build whose lines of
# the list a build takes, where it is another build at other sizes. Where
# DV_BATCH_<build>_<start> is set, the runs of that build and start kind go
# to it as one batch of rows, in which @ROWS@, @OUT@, @JOBS@ and @LIMIT@ stand
# for the rows file, the log folder, the runs at a time and the time limit.
set -u
out_dir=$1
jobs=$2
shift 2
builds=("$@")
here=$(cd "$(dirname "$0")" && pwd)
list=$here/tests/test_list.txt
known=$here/tests/known_failures.txt
# Generous, because the 32-port runs share the machine with lint in CI
limit=${DV_TEST_TIMEOUT:-1800}

if [ ! -f "$list" ] || [ ! -f "$known" ]; then
  echo "FAIL test list or known-failures list missing"
  echo "0 passed, 1 failed"
  exit 1
fi

runs=$out_dir/runs
mkdir -p "$runs"
rm -f "$runs"/*.log "$runs"/*.rc "$runs"/*.cpu

declare -A listed chosen seen

# One line a run: build test seed start label
jobfile=$runs/jobs.txt
: > "$jobfile"
bad=0
# DV_TEST_MATCH, a regular expression, picks tests by name, and
# DV_TEST_SKIP leaves tests out
match=${DV_TEST_MATCH:-.}
skip=${DV_TEST_SKIP:-}
while read -r name seed start rest; do
  case "$name" in ''|'#'*) continue ;; esac
  echo "$name" | grep -Eq "$match" || continue
  if [ -n "$skip" ] && echo "$name" | grep -Eq "$skip"; then continue; fi
  if [ "$start" != random ] && [ "$start" != plain ]; then
    echo "FAIL test list line for $name has no start state"
    bad=$((bad + 1))
    continue
  fi
  label=$name
  [ -n "${seen[$name]:-}" ] && label=$name.$seed
  seen[$name]=1
  for b in "${builds[@]}"; do
    as=DV_LIST_$b
    as=${!as:-$b}
    if [ -n "$rest" ] && ! echo " $rest " | grep -q " $as "; then continue; fi
    # DV_SUBSET_<build> names the tests that run in that build, where set
    subset=DV_SUBSET_$b
    listed[$b]=$(( ${listed[$b]:-0} + 1 ))
    if [ -n "${!subset:-}" ] && ! echo " ${!subset} " | grep -q " $name "; then continue; fi
    chosen[$b]=$(( ${chosen[$b]:-0} + 1 ))
    var=DV_RUN_${b}_${start}
    if [ -z "${!var:-}" ]; then
      echo "FAIL no run command for build $b ($var)"
      bad=$((bad + 1))
      continue
    fi
    echo "$b $name $seed $start $label" >> "$jobfile"
  done
done < "$list"

# Runs start build by build in the order given, so that a caller that names
# its dearest build first keeps the long runs off the end of the part
for b in "${builds[@]}"; do
  awk -v b="$b" '$1 == b' "$jobfile"
done > "$jobfile.ordered"
mv "$jobfile.ordered" "$jobfile"

run_one() {
  local b=$1 name=$2 seed=$3 start=$4 label=$5
  local var=DV_RUN_${b}_${start}
  local cmd=${!var}
  cmd=${cmd//@TEST@/$name}
  cmd=${cmd//@SEED@/$seed}
  cmd=${cmd//@START@/$seed}
  cmd=${cmd//@LABEL@/$label}
  local TIMEFORMAT='%U %S' rc
  { time { timeout "$limit" bash -c "$cmd" > "$runs/$b.$label.log" 2>&1; rc=$?; } ; } 2> "$runs/$b.$label.cpu"
  echo $rc > "$runs/$b.$label.rc"
}
export -f run_one
export runs limit
for v in $(compgen -e | grep '^DV_RUN_'); do export "$v"; done

# Batches first, build by build in the order of the job list, then the runs
# that have no batch command, one at a time up to the job count
: > "$jobfile.single"
groups=$(awk '{ print $1 "_" $4 }' "$jobfile" | awk '!seen[$0]++')
for group in $groups; do
  var=DV_BATCH_$group
  if [ -z "${!var:-}" ]; then
    awk -v g="$group" '$1 "_" $4 == g' "$jobfile" >> "$jobfile.single"
    continue
  fi
  rows=$runs/$group.rows
  awk -v g="$group" '$1 "_" $4 == g { print $1 "." $5, "+test=" $2, "+seed=" $3, "+build=" $1 }' \
    "$jobfile" > "$rows"
  # A 32-port run takes up to 6.4 GB, so the batches of the builds in
  # DV_BIG_BUILDS run DV_BIG_JOBS at a time, and one at a time across the
  # parts that share the lock file DV_BIG_LOCK
  group_jobs=$jobs
  lock=
  if [[ " ${DV_BIG_BUILDS:-} " == *" ${group%_*} "* ]]; then
    group_jobs=${DV_BIG_JOBS:-$jobs}
    [ "$group_jobs" -gt "$jobs" ] && group_jobs=$jobs
    lock=${DV_BIG_LOCK:-}
  fi
  cmd=${!var}
  cmd=${cmd//@ROWS@/$rows}
  cmd=${cmd//@OUT@/$runs}
  cmd=${cmd//@JOBS@/$group_jobs}
  cmd=${cmd//@LIMIT@/$limit}
  echo "${group%_*}: $(wc -l < "$rows") runs in one build, $group_jobs at a time," \
    "random start state from seed ${DV_START_SEED:-}"
  TIMEFORMAT='%U %S'
  if [ -n "$lock" ]; then
    { time flock "$lock" bash -c "$cmd" > "$runs/$group.batch.log" 2>&1 ; } 2> "$runs/$group.batch.cpu"
  else
    { time bash -c "$cmd" > "$runs/$group.batch.log" 2>&1 ; } 2> "$runs/$group.batch.cpu"
  fi
done
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$jobfile.single"

passed=0
failed=$bad
expected=0
report=()
while read -r b name seed start label; do
  log=$runs/$b.$label.log
  rc=$(cat "$runs/$b.$label.rc" 2>/dev/null || echo 99)
  reason=$(awk -v t="$label" -v b="$b" '($1 == t || $1 == "*") && $2 == b { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$known")
  ok=0
  if [ "$rc" = 0 ] && grep -q "^TEST_RESULT PASS $name " "$log"; then ok=1; fi
  if [ $ok = 1 ]; then
    passed=$((passed + 1))
    [ -n "$reason" ] && report+=("XPASS $name $b seed $seed: passed, but is listed as a known failure")
  else
    why=$(grep -m1 -E "TB_ERROR|ERROR|%Error|%Fatal" "$log" | cut -c1-200)
    [ "$rc" = 124 ] && why="wall-clock time-out after ${limit} s"
    [ -z "$why" ] && why="no result line (exit $rc)"
    if [ -n "$reason" ]; then
      expected=$((expected + 1))
      report+=("XFAIL $name $b seed $seed: known failure: $reason")
    else
      failed=$((failed + 1))
      report+=("FAIL $name $b seed $seed: $why")
    fi
  fi
done < "$jobfile"

for line in "${report[@]+"${report[@]}"}"; do echo "$line"; done
if [ "$failed" != 0 ] && [ -n "${DV_START_SEED:-}" ]; then
  echo "A run of a shared build repeats alone with make top-test TEST=<test> SEED=<seed>" \
    "BUILD=<build> START_SEED=$DV_START_SEED"
fi

# CPU seconds (user and system) of the runs, per build
{
  while read -r b name seed start label; do
    [ -f "$runs/$b.$label.cpu" ] && echo "$b 1 $(cat "$runs/$b.$label.cpu")"
  done < "$jobfile"
  for group in $groups; do
    [ -f "$runs/$group.batch.cpu" ] &&
      echo "${group%_*} $(wc -l < "$runs/$group.rows") $(cat "$runs/$group.batch.cpu")"
  done
} | awk 'NF == 4 { cpu[$1] += $3 + $4; n[$1] += $2 }
  END { for (b in cpu) printf "%s: %d runs, %d CPU seconds\n", b, n[b], cpu[b] }' | sort
for b in "${builds[@]}"; do
  subset=DV_SUBSET_$b
  if [ -n "${!subset:-}" ]; then
    echo "$b: ${chosen[$b]:-0} of ${listed[$b]:-0} tests run here, the rest run in make dv-test-full"
  fi
done
echo "$expected known failures, listed in dv/tests/known_failures.txt"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
