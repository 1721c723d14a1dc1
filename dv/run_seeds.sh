#!/usr/bin/env bash
# Runs top-level tests over a range of seeds, one batch per build.
# usage: run_seeds.sh OUT_DIR "TESTS" SEED_FIRST SEED_COUNT BUILD...
# The batch command of a build comes from DV_SEEDS_<build>, in which @ROWS@
# and @OUT@ stand for the rows file and the folder of the run logs. Where
# DV_SEEDS_RUN_<build> is set instead, it is the command of one run, with
# @TEST@ and @SEED@ in place, and the rows run DV_SEEDS_JOBS at a time, each
# cut off after DV_SEEDS_TIMEOUT seconds.
set -u
out_dir=$1
tests=$2
first=$3
count=$4
shift 4
builds=("$@")

if [ -z "$tests" ] || [ "${#builds[@]}" = 0 ] || [ "$count" -lt 1 ]; then
  echo "FAIL no tests, no builds or no seeds given"
  echo "0 passed, 1 failed"
  exit 1
fi
last=$((first + count - 1))
jobs=${DV_SEEDS_JOBS:-3}
limit=${DV_SEEDS_TIMEOUT:-1800}

# One run of a per-run command: test, seed and folder of the run logs
run_row() {
  local cmd=${DV_SEEDS_CMD//@TEST@/$1}
  cmd=${cmd//@SEED@/$2}
  timeout "$limit" bash -c "$cmd" > "$3/$1.$2.log" 2>&1
  echo $? > "$3/$1.$2.rc"
}
export -f run_row
export limit

# Rows of each build, one batch per build so that its testbench is built once
bad=0
for b in "${builds[@]}"; do
  dir=$out_dir/$b
  mkdir -p "$dir/runs"
  : > "$dir/rows.txt"
  for t in $tests; do
    for ((s = first; s <= last; s++)); do
      rm -f "$dir/runs/$t.$s.log" "$dir/runs/$t.$s.rc"
      echo "$t.$s +test=$t +seed=$s +build=$b" >> "$dir/rows.txt"
    done
  done
  var=DV_SEEDS_$b
  run=DV_SEEDS_RUN_$b
  if [ -z "${!var:-}" ] && [ -z "${!run:-}" ]; then
    echo "FAIL no batch or run command for build $b ($var, $run)"
    bad=$((bad + 1))
    continue
  fi
  echo "$b: $(wc -l < "$dir/rows.txt") runs, seeds $first to $last, logs in $dir/runs"
  start=$(date +%s)
  if [ -n "${!run:-}" ]; then
    # Test names hold no dot, so the label splits into test and seed
    sed 's/^\([^ .]*\)\.\([0-9]*\) .*/\1 \2/' "$dir/rows.txt" |
      DV_SEEDS_CMD=${!run} xargs -P "$jobs" -L 1 bash -c 'run_row "$1" "$2" "$0"' "$dir/runs" \
      > "$dir/batch.log" 2>&1
  else
    cmd=${!var}
    cmd=${cmd//@ROWS@/$dir/rows.txt}
    cmd=${cmd//@OUT@/$dir/runs}
    bash -c "$cmd" > "$dir/batch.log" 2>&1
  fi
  echo "$b: batch took $(( $(date +%s) - start )) s"
done

# Counts per test and build, and the first error line of each failing run
passed=0
failed=$bad
summary=()
for b in "${builds[@]}"; do
  for t in $tests; do
    ok=0
    ko=0
    seeds=""
    for ((s = first; s <= last; s++)); do
      log=$out_dir/$b/runs/$t.$s.log
      rc=$(cat "$out_dir/$b/runs/$t.$s.rc" 2>/dev/null || echo 99)
      if [ "$rc" = 0 ] && grep -q "^TEST_RESULT PASS $t " "$log" 2>/dev/null; then
        ok=$((ok + 1))
        continue
      fi
      ko=$((ko + 1))
      seeds="$seeds $s"
      why=$(grep -m1 -E "TB_ERROR|ERROR|%Error|%Fatal" "$log" 2>/dev/null | cut -c1-200)
      [ "$rc" = 124 ] && why="wall-clock time-out"
      [ -z "$why" ] && why="no result line (exit $rc)"
      echo "FAIL $t $b seed $s: $why"
    done
    passed=$((passed + ok))
    failed=$((failed + ko))
    summary+=("$t $b seeds $first to $last: $ok passed, $ko failed${seeds:+, failing seeds$seeds}")
  done
done
for line in "${summary[@]}"; do echo "$line"; done
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
