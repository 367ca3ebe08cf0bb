`verilator_config

// coverage exclusions, read by verilator at the coverage build, one reason each

// testbench code and the simulator's own std package are not part of the measured design
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"

// the package holds types, constants and functions whose lines count in the files that use them
coverage_off -file "rtl/nb_pkg.sv"
