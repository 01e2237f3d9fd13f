`verilator_config
// Testbench and checker code stays uninstrumented to keep builds and runs short.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*_chk.sv"
