# Shared tables of the layout reports: worst slack per corner, clock
# insertion delay and hold buffer count.

proc rpa_slack_table { report } {
  puts $report [format "%-6s %12s %12s %12s %12s" corner setup_ps hold_ps setup_tns_ps hold_tns_ps]
  foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    set setup [sta::worst_slack_scene $scene max]
    set hold [sta::worst_slack_scene $scene min]
    set setup_tns [sta::total_negative_slack_scene_cmd $scene max]
    set hold_tns [sta::total_negative_slack_scene_cmd $scene min]
    puts $report [format "%-6s %12.1f %12.1f %12.1f %12.1f" $corner \
      [sta::time_sta_ui $setup] [sta::time_sta_ui $hold] \
      [sta::time_sta_ui $setup_tns] [sta::time_sta_ui $hold_tns]]
  }
}

# Rising clock arrival at every register and macro clock pin, the latest
# over the corners (WC) and the earliest (BC).
proc rpa_insertion_table { report } {
  foreach {corner delay} {WC max BC min} {
    set flops {}
    set macros {}
    foreach pin [all_registers -edge_triggered -clock_pins] {
      set vertex [lindex [$pin vertices] 0]
      set path [sta::vertex_worst_arrival_path_rf $vertex rise $delay]
      if { $path == "NULL" } {
        error "no clock arrival at [get_full_name $pin]"
      }
      set arrival [sta::time_sta_ui [$path arrival]]
      if { [[[sta::sta_to_db_inst [$pin instance]] getMaster] isBlock] } {
        lappend macros $arrival
      } else {
        lappend flops $arrival
      }
    }
    if { [llength $flops] == 0 } {
      error "no flip-flop clock pins with an arrival"
    }
    set flops [lsort -real $flops]
    set median [lindex $flops [expr {[llength $flops] / 2}]]
    set macro_max [expr {[llength $macros] ? [tcl::mathfunc::max {*}$macros] : 0.0}]
    puts $report [format "insertion_ps %s %.1f %.1f %.1f %.1f %d %d" $corner \
      [lindex $flops 0] $median [lindex $flops end] $macro_max [llength $flops] [llength $macros]]
  }
}

# The resizer names every buffer that it inserts for hold hold<N>, inside
# the unit's hierarchy or at the wrapper.
proc rpa_hold_buffer_count { report } {
  set hold_buffers 0
  foreach inst [[ord::get_db_block] getInsts] {
    if { [string match hold* [lindex [split [$inst getName] /] end]] } {
      incr hold_buffers
    }
  }
  puts $report "hold_buffers $hold_buffers"
}

proc rpa_worst_paths { } {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      puts "== $corner $delay"
      report_checks -corner $corner -path_delay $delay -format full_clock_expanded \
        -fields {slew cap fanout input_pins}
    }
  }
}
