# Keeps the resizer off the carry outputs of the full-adder cells in the
# step that sources this file.

# Hold repair of this OpenROAD build takes the SN output of an FAx1 cell for
# a load of its own CON net, because the Liberty cell has an arc from CON to
# SN, and then stops with ODB-1200 when it buffers that net. The carry nets
# stay inside the adder chains, so they are marked dont_touch and the
# buffers go on the other nets of the path.
foreach inst [get_cells -hierarchical -filter "ref_name == FAx1_ASAP7_75t_R"] {
  foreach pin [get_pins -of_objects $inst -filter "direction == output"] {
    set net [get_nets -of_objects $pin]
    if { $net != "" && [get_property $pin lib_pin_name] == "CON" } {
      set_dont_touch $net
    }
  }
}
