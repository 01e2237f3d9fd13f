source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set store_prefix u_cmd_frontend.u_compute_store
set unit_prefix u_cmd_frontend.
set summary [open $::env(REPORTS_DIR)/synth_flat.txt w]
proc say { line } {
  puts $::summary $line
  puts $line
}

# AREA AND SLACK OF THE FLAT NETLIST
set area ""
set stat [open $::env(REPORTS_DIR)/synth_stat.txt r]
while { [gets $stat line] >= 0 } {
  regexp {Chip area for module '\\rpa_top': ([0-9.]+)} $line -> area
}
close $stat
if { $area == "" } {
  say "  no chip area of rpa_top in synth_stat.txt"
  close $summary
  exit 1
}
say [format "Flat netlist: standard-cell area %.0f um2, worst setup slack %.0f ps at corner WC" \
  $area [sta::worst_slack -max]]

# OUTPUT PINS OF THE COMPUTE-SIDE DESCRIPTOR STORE
set pins {}
foreach inst [get_cells -filter "ref_name =~ fakeregfile*"] {
  if { [string match "$store_prefix*" [get_full_name $inst]] } {
    foreach pin [get_pins -of_objects $inst -filter "direction == output"] {
      lappend pins $pin
    }
  }
}
say "Paths from the $store_prefix macro outputs at corner WC"
say "  output pins [llength $pins]"
if { [llength $pins] == 0 } {
  say "  no macro of the store found, is the design flat?"
  close $summary
  exit 1
}

# ENDPOINTS
set worst ""
set outside 0
set paths [find_timing_paths -path_delay max -through $pins -group_path_count 100000 \
  -endpoint_path_count 1]
foreach path $paths {
  set endpoint [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  if { $worst == "" || $slack < [lindex $worst 1] } {
    set worst [list $endpoint $slack]
  }
  if { ![string match "$unit_prefix*" $endpoint] } {
    say "  ends outside the front end: $endpoint"
    incr outside
  }
}
say "  endpoints [llength $paths], outside the front end $outside"
if { $worst != "" } {
  say [format "  worst slack %.0f ps at %s" [lindex $worst 1] [lindex $worst 0]]
}
close $summary
if { [llength $paths] == 0 || $outside > 0 } {
  exit 1
}
