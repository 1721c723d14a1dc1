# Synthesis of one top level at the slow corner, driven by the environment

set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)

foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
if {[string trim $env(SYNTH_DONT_USE)] ne ""} {
  set_dont_use $env(SYNTH_DONT_USE)
}
set_thread_count $env(SYNTH_THREADS)
set_design_rules -same_polarity
set_reset_inputs $env(SYNTH_RESET)

# File list words: sources, +incdir+, -I and +define+
proc read_file_list {path} {
  set sources {}
  set options {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
          lappend options -include $dir
        }
      } elseif {[regexp {^-I(.+)$} $word -> dir]} {
        lappend options -include $dir
      } elseif {[regexp {^\+define\+(.+)$} $word -> defines]} {
        foreach define [split [string trimright $defines +] +] {
          lappend options -define $define
        }
      } elseif {[string index $word 0] in {+ -}} {
        error "file list $path: unsupported word $word"
      } else {
        lappend sources $word
      }
    }
  }
  close $handle
  return [list $options $sources]
}

# Repeated units built once, each with the ports of its text
proc env_words {name} {
  if {[info exists ::env($name)]} {
    return [string trim $::env($name)]
  }
  return ""
}
set keep [env_words SYNTH_KEEP]
if {$keep ne ""} {
  set_keep_hierarchy -ports {*}$keep
}

lassign [read_file_list $env(SYNTH_FILELIST)] list_options sources
set parameters {}
foreach parameter [env_words SYNTH_PARAMS] {
  lappend parameters -parameter $parameter
}
read_rtl -top $top {*}$parameters {*}$list_options {*}$sources

read_sdc $env(SYNTH_SDC)

# Effort of the mapping, empty for the default, and the inner stages that
# guide the equivalence checker
set synth_options {}
set effort [env_words SYNTH_EFFORT]
if {$effort ne ""} {
  lappend synth_options -effort $effort
}
set stages [env_words SYNTH_STAGES]
if {$stages ne ""} {
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options

report_results > $out/summary.rpt
report_worst_slack -max > $out/slack.rpt
report_checks -path_delay max -path_count 5 -format full > $out/timing.rpt
report_cell_usage > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/endpoints.rpt

# Worst path into each unit, from name=pattern words on instance names
set handle [open $out/units.rpt w]
close $handle
if {[info exists env(SYNTH_UNITS)]} {
  foreach unit $env(SYNTH_UNITS) {
    lassign [split $unit =] name pattern
    set handle [open $out/units.rpt a]
    puts $handle "Unit $name ($pattern)"
    close $handle
    report_checks -to $pattern -format full >> $out/units.rpt
  }
}

write_netlist $out/netlist.v
