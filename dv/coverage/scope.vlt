`verilator_config

// Only the product RTL and the cover points are counted. The testbench
// classes are left uninstrumented because their counters slow every run.
coverage_off -file "*dv/tb/amu_tb.sv"
coverage_off -file "*dv/tb/amu_tb_pkg.sv"
coverage_off -file "*dv/tb/amu_tb_*.svh"
coverage_off -file "*dv/unit/*"
coverage_off -file "*syn/models/*"
