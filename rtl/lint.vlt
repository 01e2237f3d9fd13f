`verilator_config
// The package carries the sizes of the whole engine, and each unit uses a part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rpa_pkg.sv"
// The compute job link carries the whole descriptor, and the compute units read only their own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rpa_cjob_if.sv" -match "*'desc'*"
