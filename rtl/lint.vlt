`verilator_config

// package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/nb_pkg.sv"

// assertions are disabled by the asynchronous reset, which verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
