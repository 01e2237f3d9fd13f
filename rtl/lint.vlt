`verilator_config
// The package carries the sizes of the whole engine, and each unit uses a part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rpa_pkg.sv"
// The compute job link carries the whole descriptor, and the compute units read only their own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rpa_cjob_if.sv" -match "*'desc'*"
// The macro depth selects a macro only in the RPA_MACROS build, so the behavioural array leaves it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rpa_ram_1r1w.sv" -match "*MacroDepth*"
