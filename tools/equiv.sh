#!/bin/bash
# Proves a netlist equal to the RTL of its top with eqcheck
# usage: tools/equiv.sh FILELIST TOP NETLIST WORKDIR STAGES [NAME=VALUE ..]
# SYNTH_LIBS names the cell and macro libraries. Exits 0 only on a proof.
set -euo pipefail

filelist=$1
top=$2
netlist=$3
work=$4
stages=$5
shift 5

# eqcheck refuses links and inputs in its own folder, so inputs go one below
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"

lib_words=()
lib_list=""
for lib in $SYNTH_LIBS; do
  lib_words+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done
param_words=()
for param in "$@"; do
  param_words+=(-G "$param")
done

gatesyn ref --top "$top" "${param_words[@]}" "${lib_words[@]}" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" -f "$filelist" \
  > "$work/ref.log" 2>&1

# A unit without registers has no clock to name
clocks="'clk_i'"
if ! grep -qE '^ *input +clk_i *;' "$work/in/net.v"; then
  clocks=""
fi

# Both designs start from a reset held for two clock ticks. Without it the
# checker looked for a relation between the registers from every power-up
# state, and on the operation network and the tracker it found none in 30
# minutes.
reset_lines=""
if [ -n "$clocks" ] && grep -qE "^ *input +${EQUIV_RESET:-rst_ni} *;" "$work/in/net.v"; then
  reset_lines="reset: {${EQUIV_RESET:-rst_ni}: 0}
reset_cycles: 2"
fi

hints=""
if [ -n "$stages" ] && [ -d "$stages" ]; then
  cp -r "$(realpath "$stages")" "$work/in/stages"
  hints="hints: ['in/stages']"
fi

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clocks]
budget_wall_s: ${EQUIV_WALL:-1800}
threads: ${EQUIV_THREADS:-2}
$reset_lines
$hints
JOB

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
grep -h 'Verdict' eqcheck.log | tail -1 | cut -c1-200
exit $status
