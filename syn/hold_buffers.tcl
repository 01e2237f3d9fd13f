# Raises the resizer's cap on new buffers for every call of repair_timing in
# the step that sources this file.

# The front end drives the read and compute descriptor buses out of a unit
# with a short clock tree, so their BC hold against the partner clock needs
# long buffer chains. Hold repair at clock tree synthesis stopped at the
# default cap of 20% new buffers (1,709 buffers, -8.4 ps left). The softmax
# and the KV read engine source it for their wider hold margins.
if { [info procs ::rpa_stock_repair_timing] == "" } {
  rename ::repair_timing ::rpa_stock_repair_timing
  proc ::repair_timing { args } {
    ::rpa_stock_repair_timing -max_buffer_percent $::env(RPA_MAX_BUFFER_PERCENT) {*}$args
  }
}
