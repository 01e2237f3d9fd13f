# Every input bit that reaches a register or macro needs about one clock
# insertion delay of hold buffering against the 50 ps minimum input delay.
# The wide-input units need more than the resizer's default cap of 20% new
# buffers, so the cap is raised here for every call of repair_timing.
if { [info procs ::rpa_stock_repair_timing] == "" } {
  rename ::repair_timing ::rpa_stock_repair_timing
  proc ::repair_timing { args } {
    ::rpa_stock_repair_timing -max_buffer_percent 60 {*}$args
  }
}
