set clk_period 2222

# port budgets in ps
set input_delay_max 444
set input_delay_min 40
set output_delay_max 444
set output_delay_min -10

create_clock -name clk -period $clk_period [get_ports clk_i]

set reset_port [get_ports rst_ni]
set data_inputs [all_inputs -no_clocks]

# boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# a neighbor unit's flops hang on the same clock tree, so the port delays
# are taken from the clock pin of one of this unit's flops on the ungated
# clock. Before clock tree synthesis that pin has no latency. After it the
# ports carry the insertion delay that a neighbor flop sees, which keeps hold
# repair from buffering every input for the tree alone.
set reference_pin ""
set register_clocks [all_registers -edge_triggered -clock_pins]
foreach pin [get_pins -of_objects [get_nets clk_i]] {
  if {[lsearch -exact $register_clocks $pin] >= 0} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq ""} {
  error "no flop on the ungated clock to take the port delays from"
}

# The maximum delays leave a fifth of the period for the logic on the far
# side of the port, and the minimum delays model a fast neighbor flop (clock
# to output at the fast corner, and a 10 ps hold requirement on its input).
foreach {check value} [list -max $input_delay_max -min $input_delay_min] {
  set_input_delay $check $value -clock clk -reference_pin $reference_pin $data_inputs
}
foreach {check value} [list -max $output_delay_max -min $output_delay_min] {
  set_output_delay $check $value -clock clk -reference_pin $reference_pin [all_outputs]
}

# Functional timing holds the scan control at 0, which selects the retimed
# resets and leaves the clock gates to their enables. The scan mode is not
# timed by this flow.
set test_mode_port [get_ports -quiet test_mode_i]
if {[llength $test_mode_port] > 0} {
  set_case_analysis 0 $test_mode_port
}

# the tops take rst_ni straight from the pad into the reset synchronizer and
# the clear pins of the retiming flops. Assertion is asynchronous. At the
# release the synchronizer absorbs a late removal, and the retiming flops
# still see a low data input for two edges, so the port has no timing
# relation to the clock. In a unit, rst_ni is a retimed copy and keeps the
# port delays above.
if {[string match nb_top_* [current_design]]} {
  set_false_path -from $reset_port
}
