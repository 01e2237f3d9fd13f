`verilator_config
// The wrapper is linted with the whole file list, so the packages of other units go unused.
lint_off -rule UNUSEDPARAM -file "*rtl/softmax/rpa_softmax_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/reader/rpa_kv_reader_pkg.sv"
