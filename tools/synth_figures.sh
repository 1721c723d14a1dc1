#!/usr/bin/env bash
# Figures of one synthesis run from gatesyn's log and reports
#
# Usage: synth_figures.sh OUTDIR TOP
# Writes OUTDIR/figures.rpt and prints it. Exits 1 when a figure is missing
# or a line it reads does not parse, and 2 when the layout estimate (the
# note FLOW-040, timed after repair) misses the clock.
set -euo pipefail

out=$1
top=$2
log=$out/synth.log
summary=$out/summary.rpt

fail() {
  echo "synth figures: $*" >&2
  exit 1
}

[ -s "$log" ] || fail "no log $log"
[ -s "$summary" ] || fail "no summary $summary"

note=$(grep -m1 '\[FLOW-040\]' "$log" || true)
[ -n "$note" ] || fail "no FLOW-040 note in $log"
if [[ $note =~ met\ with\ ([0-9.]+)\ ps\ to\ spare ]]; then
  estimate=${BASH_REMATCH[1]}
elif [[ $note =~ miss[a-z]*\ by\ ([0-9.]+)\ ps ]]; then
  estimate=-${BASH_REMATCH[1]}
else
  fail "FLOW-040 note does not parse: $note"
fi

cells=$(awk '$1 == "cells" { print $2 }' "$summary")
registers=$(awk '$1 == "registers" { print $2 }' "$summary")
area=$(awk '$1 == "area" { print $2 }' "$summary")
wires=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$summary")
tns=$(awk '$1 == "total" && $2 == "negative" { print $4 }' "$summary")
memory=$(awk '$1 == "peak" && $2 == "memory" { print $3, $4 }' "$summary")
for figure in cells registers area wires memory; do
  [ -n "${!figure}" ] || fail "no $figure in $summary"
done

# Read whole files rather than stop a pipe early, which would end the
# script under pipefail
latest=$(sed -n 's/.*\[FLOW-046\] the latest path runs from \([^;]*\);.*/\1/p' "$log")
latest=${latest%%$'\n'*}
worst_wire=$(awk 'match($0, /^Endpoint (.*), slack .*, from (.*)$/) && !done {
  sub(/^Endpoint /, ""); split($0, part, /, slack [^,]*, from /); print "from " part[2] " to " part[1]; done = 1 }' \
  "$out/endpoints.rpt")

{
  echo "top $top"
  echo "cells $cells"
  echo "registers $registers"
  echo "area $area"
  echo "slack_layout_estimate_ps $estimate"
  echo "slack_estimated_wires_ps $wires"
  echo "tns_estimated_wires_ps ${tns:-0}"
  echo "peak_memory $memory"
  echo "latest_path_layout_estimate ${latest:-unknown}"
  echo "worst_path_estimated_wires ${worst_wire:-none negative}"
} > "$out/figures.rpt"
cat "$out/figures.rpt"

if awk -v s="$estimate" 'BEGIN { exit !(s < 0) }'; then
  echo "synth figures: $top misses the clock by the layout estimate ($estimate ps)" >&2
  exit 2
fi
