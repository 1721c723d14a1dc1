# Routed block: unrouted nets, router DRC count, constraint gaps and worst
# slack of each check at each corner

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

# Constraint gaps
# check_setup lists the input ports (other than the clock) and the output
# ports that lack a minimum or a maximum delay, and the endpoints that no
# check times, each set under a warning that gives its count. The first
# timing update can add the timer's own library notes to the same file, and
# these are copied to the log. Any other line leaves the figure out of the
# summary, which then fails the block.
proc setup_gaps {option report} {
  check_setup -verbose $option > $report
  set handle [open $report]
  set lines [split [read $handle] "\n"]
  close $handle
  set count 0
  foreach line $lines {
    if {[regexp {^Warning: There (?:is|are) ([0-9]+) } $line -> number]} {
      incr count $number
    } elseif {[regexp {^\[(?:INFO|WARNING) [A-Z]+-[0-9]+\] } $line]} {
      puts $line
    } elseif {[string trim $line] ne "" && ![regexp {^\s+\S+$} $line]} {
      puts "error: unparsed line in $report: $line"
      return ""
    }
  }
  return $count
}

set gaps [dict create]
foreach {key option} {
  "inputs without delay" -no_input_delay
  "outputs without delay" -no_output_delay
  "unconstrained endpoints" -unconstrained_endpoints
} {
  set report $::env(REPORTS_DIR)/pnr_setup_[string trimleft $option -].rpt
  dict set gaps $key [setup_gaps $option $report]
}

# Recovery and removal are timed in their own path group, apart from setup
# and hold. A block without a register that has a clear or set pin has no
# such check, and says none. Otherwise a check with no path in a corner
# leaves its line out, and the summary then fails the block.
set sta_recovery_removal_checks_enabled 1
proc worst_by_check {corner delay} {
  set worst {}
  foreach path [find_timing_paths -corner $corner -path_delay $delay \
                  -group_path_count 1 -endpoint_path_count 1] {
    set check [expr {[$path path_group] eq "asynchronous" ? "async" : "sync"}]
    set slack [sta::time_sta_ui [$path slack]]
    if {![dict exists $worst $check] || $slack < [dict get $worst $check]} {
      dict set worst $check $slack
    }
  }
  return $worst
}

set async_pins [llength [all_registers -async_pins]]

set handle [open $::env(REPORTS_DIR)/pnr_summary.rpt w]
puts $handle "block $::env(DESIGN_NAME)"
puts $handle "cells [llength [[ord::get_db_block] getInsts]]"
puts $handle "unrouted $unrouted"
puts $handle "drc $drc"
dict for {key count} $gaps {
  if {$count ne ""} {
    puts $handle "$key $count"
  }
}
foreach corner $::env(CORNERS) {
  set late [worst_by_check $corner max]
  set early [worst_by_check $corner min]
  foreach {name checks key} [list setup $late sync hold $early sync \
                               recovery $late async removal $early async] {
    if {[dict exists $checks $key]} {
      puts $handle [format "%s %s %.1f" $name $corner [dict get $checks $key]]
    } elseif {$key eq "async" && $async_pins == 0} {
      puts $handle "$name $corner none"
    }
  }
}
close $handle

# Worst release paths and the number of timed clear pins, to size the
# reset tree of a whole build from its units
set handle [open $::env(REPORTS_DIR)/pnr_reset.rpt w]
set clears [find_timing_paths -path_group asynchronous -path_delay max \
              -group_path_count 1000000 -endpoint_path_count 1]
puts $handle "clear pins [llength $clears]"
close $handle
foreach corner $::env(CORNERS) {
  report_checks -path_group asynchronous -path_delay min_max -corner $corner \
    -fields {fanout cap slew} >> $::env(REPORTS_DIR)/pnr_reset.rpt
}

# Netlist for the equivalence check, without the cells that carry no logic
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(RESULTS_DIR)/6_equiv.v
