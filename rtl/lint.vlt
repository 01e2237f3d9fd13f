`verilator_config
// The package carries the whole engine's sizes; each unit uses a part of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/rpa_pkg.sv"
