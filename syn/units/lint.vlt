`verilator_config
// A unit linted alone leaves the packages of the other units in part unused.
lint_off -rule UNUSEDPARAM -file "*rtl/*/rpa_*_pkg.sv"
// The completion fields of the compute job link are driven and read by write-back only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rpa_cjob_if.sv" -match "*'done*'*"
