#!/usr/bin/env bash
# Builds the unit testbenches and runs every unit test on its fixed seed
set -uo pipefail

verilator=${VERILATOR:-verilator}
build=${UNIT_BUILD:-build/unit}
known=dv/unit/known_failures.txt

# Builds: name, top module, file list, parameters
builds=(
  "ing16 csw_ingress_tb dv/unit/ingress/ingress.f NUM_PORTS=16,VCS_PER_CLASS=2,FLIT_W=512,PORT_ID=5,FILTER=1"
  "ing8 csw_ingress_tb dv/unit/ingress/ingress.f NUM_PORTS=8,VCS_PER_CLASS=1,FLIT_W=256,PORT_ID=3,FILTER=0"
  "alloc16 csw_alloc_tb dv/unit/alloc/alloc.f NUM_PORTS=16,VCS_PER_CLASS=2"
  "alloc8 csw_alloc_tb dv/unit/alloc/alloc.f NUM_PORTS=8,VCS_PER_CLASS=1"
  "alloc32 csw_alloc_tb dv/unit/alloc/alloc.f NUM_PORTS=32,VCS_PER_CLASS=4"
  "alloc16r csw_alloc_tb dv/unit/alloc/alloc.f NUM_PORTS=16,VCS_PER_CLASS=2,GNT_REG=1"
  "alloc8r csw_alloc_tb dv/unit/alloc/alloc.f NUM_PORTS=8,VCS_PER_CLASS=1,GNT_REG=1"
  "credit1 csw_alloc_credit_tb dv/unit/alloc/credit.f VCS_PER_CLASS=1,NUM_CAND=8"
  "credit2 csw_alloc_credit_tb dv/unit/alloc/credit.f VCS_PER_CLASS=2,NUM_CAND=16"
  "credit4 csw_alloc_credit_tb dv/unit/alloc/credit.f VCS_PER_CLASS=4,NUM_CAND=32"
  "fab1 csw_fab_elem_tb dv/unit/fab/fab.f VCS_PER_CLASS=1,FLIT_W=256,OUT_DEPTH=40,OUT_REQ_KEEP=10,OUT_QUEUE_CAP=12,NUM_DEST=32"
  "fab2 csw_fab_elem_tb dv/unit/fab/fab.f VCS_PER_CLASS=2,FLIT_W=256"
  "fab4 csw_fab_elem_tb dv/unit/fab/fab.f VCS_PER_CLASS=4,FLIT_W=512"
  "fab16 csw_fab_tb dv/unit/fab/fabric.f NUM_PORTS=16,VCS_PER_CLASS=1,FLIT_W=256"
  "fab32 csw_fab_tb dv/unit/fab/fabric.f NUM_PORTS=32,VCS_PER_CLASS=2,FLIT_W=256"
  "share csw_fab_share_tb dv/unit/fab/share.f CAP=12,OUT_CAP=20"
  "cap40 csw_fab_cap_tb dv/unit/fab/cap.f DEPTH=40,NUM_OUT=16"
  "cap48 csw_fab_cap_tb dv/unit/fab/cap.f DEPTH=48,NUM_OUT=32"
  "cap48e csw_fab_cap_tb dv/unit/fab/cap.f DEPTH=48,NUM_OUT=8"
  "slice8 csw_slice_smoke_tb dv/unit/slice/slice.f"
  "mc16 csw_snp_mcast_tb dv/unit/snp_mcast/snp_mcast.f NUM_PORTS=16,NUM_AGENTS=16"
  "mc8 csw_snp_mcast_tb dv/unit/snp_mcast/snp_mcast.f NUM_PORTS=8,NUM_AGENTS=16"
  "net16 csw_coh_net_tb dv/unit/coh_net/coh_net.f NUM_PORTS=16,NUM_AGENTS=16"
  "net32 csw_coh_net_tb dv/unit/coh_net/coh_net.f NUM_PORTS=32,NUM_AGENTS=32"
  "sf16 csw_sf_tb dv/unit/sf/sf.f SLICE=1,FLIT_W=512,SF_ENTRIES=131072,NUM_AGENTS=16"
  "sf8 csw_sf_tb dv/unit/sf/sf.f SLICE=2,FLIT_W=256,SF_ENTRIES=16384,NUM_AGENTS=4"
  "egr8 csw_egress_tb dv/unit/egress/egress.f NUM_PORTS=8,VCS_PER_CLASS=1,FLIT_W=256,PORT_ID=2"
)

# Tests: build, test, seed
tests=(
  "ing16 basic 11" "ing16 errors 12" "ing16 full 13" "ing16 timeout 14" "ing16 link 15" "ing16 reset 16" "ing16 order 17" "ing16 slice 18"
  "ing16 fast 19" "ing16 second 20" "ing16 fast_tmo 28"
  "ing8 basic 21" "ing8 errors 22" "ing8 full 23" "ing8 timeout 24" "ing8 link 25" "ing8 reset 26" "ing8 order 27"
  "ing8 fast 29" "ing8 second 30" "ing8 fast_tmo 39"
  "alloc16 random 31" "alloc16 credit 32" "alloc16 aged 33" "alloc16 fair 34" "alloc16 starve 35" "alloc16 turn 36" "alloc16 busy 37" "alloc16 share 38"
  "alloc8 random 41" "alloc8 credit 42" "alloc8 aged 43" "alloc8 fair 44" "alloc8 starve 45" "alloc8 turn 46" "alloc8 busy 47" "alloc8 share 48" "alloc8 share_aged 49"
  "alloc32 random 51" "alloc32 credit 52" "alloc32 aged 53" "alloc32 fair 54" "alloc32 starve 55" "alloc32 turn 56" "alloc32 busy 57" "alloc32 share 58"
  "alloc16r random 141" "alloc16r credit 142" "alloc16r aged 143" "alloc16r fair 144" "alloc16r starve 145" "alloc16r turn 146" "alloc16r busy 147" "alloc16r share 148"
  "alloc8r random 151" "alloc8r credit 152" "alloc8r aged 153" "alloc8r fair 154" "alloc8r starve 155" "alloc8r turn 156" "alloc8r busy 157" "alloc8r share 158" "alloc8r share_aged 159"
  "credit1 order 501" "credit2 order 502" "credit4 order 503" "credit1 aged 505"
  "credit1 aged_mixed 506" "credit1 aged_uneven 507" "credit2 aged_mixed 508" "credit4 aged_uneven 509" "credit1 rounds 510" "credit4 rounds 511"
  "fab1 random 61" "fab1 stall 62" "fab1 priority 63" "fab1 latency 64" "fab1 fair 65" "fab1 reset 66" "fab1 aged 67"
  "fab2 random 71" "fab2 stall 72" "fab2 priority 73" "fab2 latency 74" "fab2 fair 75" "fab2 reset 76" "fab2 aged 77"
  "fab4 random 81" "fab4 stall 82" "fab4 priority 83" "fab4 latency 84" "fab4 fair 85" "fab4 reset 86" "fab4 aged 87"
  "fab16 random 301" "fab16 pairs 302" "fab16 fence 303" "fab16 hold 304" "fab16 busy 305" "fab16 unpinned 306" "fab16 flood 307" "fab16 weights 308" "fab16 weights_aged 310"
  "fab32 weights 309"
  "share table 601"
  "cap40 share 701" "cap48 share 702" "cap48e share 703" "cap48e bound 704"
  "slice8 smoke 91"
  "mc16 random 101" "mc16 stall 102" "mc16 cancel 103"
  "mc8 random 111" "mc8 stall 112" "mc8 cancel 113"
  "net16 random 121" "net16 stall 122" "net16 burst 123" "net16 block 124"
  "net32 random 131" "net32 stall 132" "net32 block 133"
  "sf16 sweep 201" "sf16 lookup 202" "sf16 capacity 203" "sf16 pending 204" "sf16 count 205"
  "sf16 evict 206" "sf16 bcast 207" "sf16 ecc 208" "sf16 timeout 209" "sf16 rate 210"
  "sf16 backpressure 211" "sf16 pending_full 212" "sf16 pipe 213" "sf16 random 214" "sf16 timeout_bound 215" "sf16 flow_rate 216" "sf16 sweep_buffered 217" "sf16 sweep_timeout 218" "sf16 late_snoop 219" "sf16 posted_txn 220"
  "sf8 sweep 221" "sf8 lookup 222" "sf8 capacity 223" "sf8 pending 224" "sf8 count 225"
  "sf8 evict 226" "sf8 bcast 227" "sf8 ecc 228" "sf8 timeout 229" "sf8 rate 230" "sf8 pending_full 231" "sf8 pipe 232" "sf8 random 233" "sf8 timeout_bound 234" "sf8 flow_rate 235" "sf8 sweep_buffered 236" "sf8 sweep_timeout 237" "sf8 late_snoop 238" "sf8 posted_txn 239"
  "egr8 stall 401" "egr8 class 402" "egr8 snoop 403" "egr8 due 404" "egr8 live 405" "egr8 hold 406" "egr8 err_first 407"
)

# Verilator runs its own make with two jobs, outside any parent jobserver.
# The testbench loops are kept as loops and the C++ is built without
# optimization, which halves the build time of the 32-port allocator.
flags=(--binary --timing --assert -j 2 --timescale 1ns/1ps --unroll-count 1
  -Wno-fatal -Wno-SYNCASYNCNET -Wno-WIDTH -Wno-UNUSED
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")

mkdir -p "$build/logs"
declare -A built
declare -A build_top build_list build_params

# With UNIT_BATCH set, the simulator runs each testbench's tests as one batch
# of UNIT_JOBS runs at a time, through that command, in which @LIST@, @TOP@,
# @PARAMS@, @ROWS@, @OUT@, @JOBS@ and @LIMIT@ are replaced.
batch_cmd=${UNIT_BATCH:-}
jobs=${UNIT_JOBS:-2}
limit=300
# UNIT names one testbench folder (ingress, alloc, fab, slice, snp_mcast,
# coh_net, sf or egress) to run alone, and UNIT_BUILDS some of its builds (alloc8)
only=${UNIT:-}
only_builds=${UNIT_BUILDS:-}
# UNIT_SKIP names tests (build_test) that another part runs, and a build
# whose tests all run there is not built
skip_tests=" ${UNIT_SKIP:-} "
# With UNIT_FAIL_FAST=1 the builds after the first one with a failing test
# are not run, because the verdict is already known (mutant runs)
fail_fast=${UNIT_FAIL_FAST:-0}
stopped=0

# Source files of a file list and the lists that it takes in with -f
list_files() {
  awk 'function expand(list, line, word) {
    while ((getline line < list) > 0) {
      if (line ~ /^-f /) { split(line, word, " "); print word[2]; expand(word[2]) }
      else if (line !~ /^[-+]/ && line != "") print line }
    close(list) } BEGIN { expand(ARGV[1]) }' "$1"
}

# True when test label (build_test) is in UNIT_SKIP
left_out() {
  [[ $skip_tests == *" $1 "* ]]
}

# True when a build is left out by UNIT or UNIT_BUILDS
not_chosen() {
  if [ -n "$only" ] && [[ ${build_list[$1]} != dv/unit/$only/* ]]; then return 0; fi
  if [ -n "$only_builds" ] && [[ " $only_builds " != *" $1 "* ]]; then return 0; fi
  return 1
}

# True also when every test of the build is in UNIT_SKIP
skip_build() {
  if not_chosen "$1"; then return 0; fi
  local entry test_build test seed
  for entry in "${tests[@]}"; do
    read -r test_build test seed <<< "$entry"
    if [ "$test_build" = "$1" ] && ! left_out "${1}_$test"; then return 1; fi
  done
  return 0
}

# With UNIT_LIST_ONLY=1 the names of the chosen tests are printed and
# nothing runs
if [ "${UNIT_LIST_ONLY:-0}" = 1 ]; then
  for entry in "${builds[@]}"; do
    read -r name top list params <<< "$entry"
    build_list[$name]=$list
  done
  for entry in "${tests[@]}"; do
    read -r name test seed <<< "$entry"
    if not_chosen "$name" || left_out "${name}_$test"; then continue; fi
    echo "${name}_$test"
  done
  exit 0
fi

for entry in "${builds[@]}"; do
  read -r name top list params <<< "$entry"
  gparams=()
  IFS=, read -ra plist <<< "$params"
  for p in "${plist[@]}"; do gparams+=("-G$p"); done
  build_top[$name]=$top
  build_list[$name]=$list
  build_params[$name]="${gparams[*]}"
  if skip_build "$name"; then continue; fi
  if [ $stopped = 1 ]; then
    built[$name]=0
    continue
  fi
  if [ -n "$batch_cmd" ]; then
    rows=$build/logs/$name.rows
    : > "$rows"
    for test_entry in "${tests[@]}"; do
      read -r test_build test seed <<< "$test_entry"
      if [ "$test_build" = "$name" ] && ! left_out "${name}_$test"; then
        echo "${name}_$test +test=${name}_$test +seed=$seed" >> "$rows"
      fi
    done
    cmd=${batch_cmd//@LIST@/$list}
    cmd=${cmd//@TOP@/$top}
    cmd=${cmd//@PARAMS@/${gparams[*]}}
    cmd=${cmd//@ROWS@/$rows}
    cmd=${cmd//@OUT@/$build/logs}
    cmd=${cmd//@JOBS@/$jobs}
    cmd=${cmd//@LIMIT@/$limit}
    bash -c "$cmd"
    built[$name]=1
    if [ "$fail_fast" = 1 ]; then
      while read -r label rest; do
        if { [ "$(cat "$build/logs/$label.rc" 2>/dev/null)" != 0 ] \
            || ! grep -q "^TEST PASSED $label\$" "$build/logs/$label.log"; } \
            && ! grep -q "^$label " "$known" 2>/dev/null; then
          stopped=1
        fi
      done < "$rows"
    fi
    continue
  fi
  dir=$build/$name
  binary=$dir/Vtb
  sources=$(list_files "$list")
  stale=0
  if [ ! -f "$list" ] || [ ! -x "$binary" ]; then
    stale=1
  else
    for file in $list $sources dv/unit/run_unit.sh; do
      if [ ! -f "$file" ] || [ "$file" -nt "$binary" ]; then stale=1; fi
    done
  fi
  if [ $stale -eq 1 ]; then
    echo "unit: building $name"
    rm -rf "$dir"
    if env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "$verilator" "${flags[@]}" --top-module "$top" \
        "${gparams[@]}" --Mdir "$dir" -o Vtb -f "$list" > "$build/logs/build-$name.log" 2>&1; then
      built[$name]=1
    else
      echo "unit: build of $name failed (log in $build/logs/build-$name.log)" >&2
      built[$name]=0
    fi
  else
    built[$name]=1
  fi
done

passed=0
failed=0
expected=0
elsewhere=0
status=0

for entry in "${tests[@]}"; do
  read -r name test seed <<< "$entry"
  if not_chosen "$name"; then continue; fi
  label=${name}_${test}
  if left_out "$label"; then
    elsewhere=$((elsewhere + 1))
    continue
  fi
  log=$build/logs/$label.log
  result=FAIL
  if [ "${built[$name]}" = 1 ]; then
    if [ -n "$batch_cmd" ]; then
      code=$(cat "$build/logs/$label.rc" 2>/dev/null || echo 99)
    else
      timeout $limit "$build/$name/Vtb" +test="$label" +seed="$seed" > "$log" 2>&1
      code=$?
    fi
    if [ "$code" = 0 ] && grep -q "^TEST PASSED $label\$" "$log"; then result=PASS; fi
  elif [ $stopped = 1 ]; then
    echo "not run: an earlier build had a failing test (UNIT_FAIL_FAST)" > "$log"
  else
    echo "not run: build of $name failed" > "$log"
  fi
  if [ $result = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $label"
  elif grep -q "^$label " "$known" 2>/dev/null; then
    expected=$((expected + 1))
    echo "XFAIL $label (seed $seed, log in $log): known failure, listed in $known"
  else
    failed=$((failed + 1))
    echo "FAIL $label (seed $seed, log in $log)"
    grep -m 3 "^ERROR" "$log" | sed 's/^/  /'
    status=1
  fi
done

if [ $elsewhere -gt 0 ]; then
  echo "$elsewhere tests left to another part (UNIT_SKIP): ${UNIT_SKIP:-}"
fi
# A choice that names no test is an error, not a pass
if [ $((passed + failed + expected + elsewhere)) -eq 0 ]; then
  echo "error: no unit test ran (UNIT=${only:-all} UNIT_BUILDS=${only_builds:-all})" >&2
  status=1
fi
echo "$expected known failures"
echo "$passed passed, $failed failed"
exit $status
