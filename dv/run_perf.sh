#!/usr/bin/env bash
# Runs the perf_ tests of the test list in each build that the list gives them.
# usage: run_perf.sh OUT_DIR BUILD...
# The command of one run comes from DV_RUN_<build>_plain, as in run_tests.sh.
set -u
out_dir=$1
shift
runs=$out_dir/perf
mkdir -p "$runs"
status=0
for b in "$@"; do
  var=DV_RUN_${b}_plain
  if [ -z "${!var:-}" ]; then
    echo "$b: no run command ($var)"
    status=1
    continue
  fi
  # The perf_ tests of the test list that this build runs
  tests=$(awk -v b="$b" '$1 ~ /^perf_/ && (NF <= 3 || index(" " $0 " ", " " b " ")) { print $1 }' \
    "$(dirname "$0")/tests/test_list.txt")
  if [ -z "$tests" ]; then
    echo "$b: no perf_ test in the test list"
    status=1
    continue
  fi
  for t in $tests; do
    cmd=${!var}
    cmd=${cmd//@TEST@/$t}
    cmd=${cmd//@SEED@/1}
    cmd=${cmd//@START@/1}
    log=$runs/$b.$t.log
    timeout 600 bash -c "$cmd" > "$log" 2>&1
    rc=$?
    line=$(grep -m1 '^PERF' "$log")
    if [ -z "$line" ]; then
      echo "$b $t: no measurement (exit $rc)"
      status=1
      continue
    fi
    echo "${line#PERF }"
    if [ $rc != 0 ] || ! grep -q '^TEST_RESULT PASS' "$log"; then
      echo "  $b $t: failed or missed its target (exit $rc)"
      status=1
    fi
  done
done
exit $status
