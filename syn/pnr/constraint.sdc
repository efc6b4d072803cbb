# Unit block constraints

# Set the clock and port budgets (ps)
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min -50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# Time the ports from a register clock pin of this block
# The neighbouring units hang on the same clock tree, so their flops see about the same insertion delay as
# ours. Without a reference pin the external paths start at the ideal clock edge, and after clock tree
# synthesis every input that reaches a flop through little logic misses hold by the insertion delay.
set port_reference {}
set register_clocks [all_registers -clock_pins]
if { [llength $register_clocks] > 0 } {
  set port_reference [list -reference_pin [lindex $register_clocks 0]]
}

# Constrain every input and output
set_input_delay -max $input_max -clock clk {*}$port_reference $data_inputs
set_input_delay -min $input_min -clock clk {*}$port_reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$port_reference [all_outputs]

# Drive and load ports like a neighbouring unit
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
