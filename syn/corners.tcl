source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] corner_tables.tcl]
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file.tmp w]

rpa_slack_table $report

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terms > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

rpa_insertion_table $report
rpa_hold_buffer_count $report
close $report

rpa_worst_paths

file rename -force $report_file.tmp $report_file
