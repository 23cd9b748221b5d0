# Winterthur-TSN core clock constraints

set clk_period 2604

# Define the core clock
create_clock -name core_clock -period $clk_period [get_ports clk]

# Set the port budgets
set input_max [expr {0.2 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.2 * $clk_period}]
set output_min 0

# Refer the port delays to the clock pin of one register. The neighbouring
# unit launches and captures on the same clock tree, so a delay referred to
# the clock port would add the whole insertion delay of the tree to every
# input hold check and to every output setup check once the tree is built.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

# Constrain the inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -reference_pin $reference_pin -max $input_max $data_inputs
set_input_delay -clock core_clock -reference_pin $reference_pin -min $input_min $data_inputs

# Constrain the outputs
set_output_delay -clock core_clock -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock core_clock -reference_pin $reference_pin -min $output_min [all_outputs]

# Leave the reset untimed before placement only. Its net has no buffer tree
# until the resizer builds one, so its recovery and removal checks would
# measure one unbuffered net. The early timing script sets WTS_PRE_PLACEMENT,
# and layout times the reset like any other input.
if {[info exists ::env(WTS_PRE_PLACEMENT)]} {
  set_false_path -from [get_ports rst_n]
}
