`verilator_config

// package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/nb_pkg.sv"

// assertions are disabled by the asynchronous reset, which verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// the checks of the macro wrappers start at the second edge from a simulation-only flag with an
// initial value, because the wrappers have no reset
lint_off -rule PROCASSINIT -file "*rtl/nb_ram_*.sv"

// the reset wrappers check the reset itself, so their checks start from the same kind of flag
lint_off -rule PROCASSINIT -file "*rtl/nb_rst_*.sv"
