source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] corner_tables.tcl]
load_design 5_1_grt.odb 5_1_grt.sdc

# Global-route parasitics at both corners, for a unit that stops before
# detailed routing.
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing

set report_file $::env(REPORTS_DIR)/5_1_grt_corners.rpt
set report [open $report_file.tmp w]

rpa_slack_table $report
rpa_insertion_table $report
rpa_hold_buffer_count $report

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![[$inst getMaster] isBlock] && ![[$inst getMaster] isFiller] \
    && [[$inst getMaster] getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
puts $report "cells $cells"
close $report

rpa_worst_paths

# Worst paths through named groups of nets, given as glob patterns
if { [env_var_exists_and_non_empty RPA_PATH_GROUPS] } {
  foreach {name pattern} $::env(RPA_PATH_GROUPS) {
    set pins [get_pins -hierarchical $pattern]
    if { [llength $pins] == 0 } {
      error "no pins match $pattern"
    }
    foreach corner $::env(CORNERS) {
      puts "== $name $corner max"
      report_checks -corner $corner -path_delay max -through $pins \
        -format full_clock_expanded -fields {slew cap fanout input_pins}
    }
  }
}

file rename -force $report_file.tmp $report_file
