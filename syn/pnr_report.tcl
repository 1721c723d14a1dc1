# Routed block: unrouted nets, router DRC count and worst slack at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Markers that the detailed router left
set drc 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  set drc [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
} else {
  puts "error: no router DRC report $drc_report"
  exit 1
}

set handle [open $::env(REPORTS_DIR)/pnr_summary.rpt w]
puts $handle "block $::env(DESIGN_NAME)"
puts $handle "cells [llength [[ord::get_db_block] getInsts]]"
puts $handle "unrouted $unrouted"
puts $handle "drc $drc"
foreach corner $::env(CORNERS) {
  puts $handle [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $handle [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}
close $handle

# Netlist for the equivalence check, without the cells that carry no logic
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(RESULTS_DIR)/6_equiv.v
