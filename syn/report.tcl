source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reset_port rst_n
set timing_corner WC
set path_count 10
set memory_bit_limit 4096
set summary_file $::env(REPORTS_DIR)/synth_summary.txt

set slack_margin 222

# instance, unit, allocation in um2
set units {
  u_cmd_frontend rpa_cmd_frontend 850
  u_page_walker  rpa_page_walker  1700
  u_kv_reader    rpa_kv_reader    3250
  u_score_unit   rpa_score_unit   17500
  u_softmax      rpa_softmax      3450
  u_value_acc    rpa_value_acc    18500
  u_merge_wb     rpa_merge_wb     3300
}
set area_budget 50000
set top_module rpa_top
set unit_run [info exists ::env(RPA_UNIT)]

# A unit run keeps only the unit, instantiated as u_unit in its wrapper.
if { $unit_run } {
  foreach {instance unit budget} $units {
    if { $unit == $::env(RPA_UNIT) } {
      set area_budget $budget
    }
  }
  set units [list u_unit $::env(RPA_UNIT) $area_budget]
  set top_module $::env(DESIGN_NAME)
}

set summary [open $summary_file w]
proc say { line } {
  puts $::summary $line
  puts $line
}

# AREA FROM THE SYNTHESIS STATISTICS
set module ""
set stat [open $::env(REPORTS_DIR)/synth_stat.txt r]
while { [gets $stat line] >= 0 } {
  if { [regexp {^=== (.*) ===$} $line -> name] } {
    set module [lindex [split $name {$}] 0]
    set cells($module) 0
    set macros($module) 0
    set macro_area($module) 0.0
  } elseif { $module == "design hierarchy" } {
    continue
  } elseif { [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count] } {
    set cells($module) $count
  } elseif { [regexp {^\s+(\d+)\s+([0-9.eE+-]+)\s+fake\S+$} $line -> count area] } {
    incr macros($module) $count
    set macro_area($module) [expr { $macro_area($module) + $area }]
  } elseif { [regexp {Chip area for module '\\(.*)': ([0-9.]+)} $line -> name area] } {
    set chip_area($module) $area
  } elseif { [regexp {used for sequential elements: ([0-9.]+)} $line -> area] } {
    set sequential_area($module) $area
  }
}
close $stat

say "Standard-cell area at the slow corner (um2, macros excluded)"
say [format "%-18s %8s %9s %10s %10s %6s" unit cells area sequential allocation macros]
set missing {}
set total_cells 0
set total_area 0.0
set total_macros 0
set rows {}
foreach {instance unit budget} $units {
  lappend rows $unit $budget
}
lappend rows $top_module 0
foreach {unit budget} $rows {
  if { ![info exists chip_area($unit)] } {
    say [format "%-18s not kept as a module, check SYNTH_KEEP_MODULES" $unit]
    lappend missing "area of $unit"
    continue
  }
  set area [expr { $chip_area($unit) - $macro_area($unit) }]
  set budget_text [expr { $budget > 0 ? $budget : "-" }]
  say [format "%-18s %8d %9.0f %10.0f %10s %6d" $unit [expr { $cells($unit) - $macros($unit) }] $area \
    $sequential_area($unit) $budget_text $macros($unit)]
  set total_cells [expr { $total_cells + $cells($unit) - $macros($unit) }]
  set total_area [expr { $total_area + $area }]
  incr total_macros $macros($unit)
}
say [format "%-18s %8d %9.0f %10s %10d %6d" total $total_cells $total_area "" \
  $area_budget $total_macros]
say ""

# ARRAYS INFERRED AS MEMORIES
set memories [exec $::env(PYTHON_EXE) $::env(SCRIPTS_DIR)/mem_dump.py \
  $::env(RESULTS_DIR)/mem.json]
say "Inferred arrays over $memory_bit_limit bits"
set large 0
foreach line [split $memories "\n"] {
  set fields [split $line |]
  set depth [string trim [lindex $fields 0]]
  set width [string trim [lindex $fields 1]]
  if { [llength $fields] >= 4 && [string is integer -strict $depth]
       && [string is integer -strict $width] && $depth * $width > $memory_bit_limit } {
    set module [lindex [split [string trim [lindex $fields 3]] {$}] 0]
    say "  $depth x $width in $module"
    incr large
  }
}
if { $large == 0 } {
  say "  none"
}
say ""

# SETUP TIMING
proc unit_of { pin_name } {
  regexp {^[^/.]+} $pin_name top
  foreach {instance unit budget} $::units {
    if { $top == $instance } {
      return $unit
    }
  }
  return $::top_module
}

proc register_group { pin_name } {
  regsub -all {\[[0-9]+\]} [file dirname $pin_name] {[*]} group
  regsub {\$_[A-Z0-9_]+$} $group {} group
  return $group
}

proc logic_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set is_port [expr { [string first / [get_full_name $pin]] < 0 }]
    if { [get_property $pin direction] == "output" && !$is_port } {
      incr depth
    }
  }
  return [expr { $depth - 1 }]
}

# The reset net has no buffer tree before placement, so reset paths are
# listed apart from the data paths that decide whether the RTL can close.
set path_ends [find_timing_paths -path_delay max -corner $timing_corner \
  -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack]
set data_ends {}
set reset_ends {}
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  if { $start == $reset_port } {
    lappend reset_ends $path_end
  } else {
    lappend data_ends $path_end
  }
}

set failing 0
foreach path_end $data_ends {
  set slack [get_property $path_end slack]
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  if { ![info exists unit_worst($unit)] } {
    set unit_failing($unit) 0
    set unit_worst($unit) $path_end
  }
  if { $slack < 0 } {
    incr failing
    incr unit_failing($unit)
  }
}

say [format "Setup at corner %s, clock period %.0f ps" $timing_corner [get_property [get_clocks clk] period]]
if { [llength $data_ends] > 0 } {
  say [format "  worst data path slack %.0f ps" [get_property [lindex $data_ends 0] slack]]
}
say "  failing data endpoints $failing (of the [llength $data_ends] worst examined)"
if { [llength $reset_ends] > 0 } {
  say [format "  worst reset path slack %.0f ps (reset net not yet buffered)" \
    [get_property [lindex $reset_ends 0] slack]]
}
say ""

say "Worst path ending in each unit"
say [format "%-18s %9s %9s %6s" unit failing slack depth]
foreach {instance unit budget} $units {
  if { [info exists unit_worst($unit)] } {
    set path_end $unit_worst($unit)
    say [format "%-18s %9d %9.0f %6d" $unit $unit_failing($unit) \
      [get_property $path_end slack] [logic_depth $path_end]]
  } else {
    say [format "%-18s %9s %9s %6s" $unit - - -]
  }
}
say ""

say "Worst $path_count paths with distinct start and end registers"
set seen {}
set listed 0
foreach path_end $data_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set start_group [register_group $start]
  set end_group [register_group $end]
  if { [lsearch -exact $seen $start_group] >= 0 || [lsearch -exact $seen $end_group] >= 0 } {
    continue
  }
  lappend seen $start_group $end_group
  incr listed
  say [format "%2d  slack %6.0f ps  depth %3d  %s" $listed [get_property $path_end slack] \
    [logic_depth $path_end] [unit_of $end]]
  say "    from $start"
  say "    to   $end"
  if { $listed >= $path_count } {
    break
  }
}
say ""

# VERDICT
set missed {}
say "Checks"
set area_met [expr { $total_area < $area_budget }]
say [format "  standard-cell area %.0f um2 against %d: %s" $total_area $area_budget \
  [expr { $area_met ? "met" : "missed" }]]
if { !$area_met } {
  lappend missed "standard-cell area"
}
if { [llength $data_ends] == 0 } {
  lappend missing "setup paths"
} else {
  set worst [get_property [lindex $data_ends 0] slack]
  set slack_met [expr { $worst >= $slack_margin }]
  say [format "  worst data path slack %.0f ps against %d ps: %s" $worst $slack_margin \
    [expr { $slack_met ? "met" : "missed" }]]
  if { !$slack_met } {
    lappend missed "setup slack margin"
  }
}
close $summary

if { [llength $missing] > 0 } {
  puts "report: missing section: [join $missing {, }]"
  exit 1
}

# FULL PATH REPORTS
set detail $::env(REPORTS_DIR)/synth_paths.rpt
report_checks -path_delay max -corner $timing_corner -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 > $detail

# A unit run only warns. Its area target is our own allocation, and its
# ports carry the assumed SDC delays, so a port path can miss the margin
# that the full design meets (the value accumulator's tile_whead input).
if { [llength $missed] > 0 } {
  if { $unit_run } {
    puts "report: warning, missed in the unit run: [join $missed {, }]"
  } else {
    puts "report: missed target: [join $missed {, }]"
    exit 1
  }
}
