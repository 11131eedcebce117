`verilator_config

// Package constants also serve the register header, the testbench and the
// reduced builds, so not every one is read by every build.
lint_off -rule UNUSEDPARAM -file "*/amu_hn_pkg.sv"

// Assertions are disabled by the asynchronous reset, which Verilator reports
// as a synchronous use of the reset net.
lint_off -rule SYNCASYNCNET
