# Besra-NPU timing constraints, ASAP7 units (ps, fF)
current_design $::env(DESIGN_NAME)

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# External budgets
# The AXI fabric and the reset synchronizer sit on clk outside the block, and max
# delays give them 30% of the cycle. Min delays follow the fast corner's fastest flop
# (DFFHQNx1, CLK to QN 32.2 ps). Every input is launched no earlier than that and then
# passes the input driver (BUFx2, 12.8 ps at least), so it changes no earlier than
# about 43 ps. Every output is held until 45 ps, which covers that and the largest
# flop hold time of the library (34.6 ps), so the hold that a unit's outputs are held
# to is never less than what its neighbour's inputs are credited with.
set input_max [expr {0.3 * $clk_period}]
set input_min 30
set output_max [expr {0.3 * $clk_period}]
set output_min -45

# Port reference
# Port delays are taken from the clock at a flop of the unit's own tree, because the
# flops that launch and capture them in the neighbouring units hang on the same
# balanced tree and see the same insertion delay at each corner.
set clock_pins [lmap pin [all_registers -edge_triggered -clock_pins] {
  list [get_full_name $pin] $pin
}]
set reference [lindex [lsort -index 0 $clock_pins] 0 1]

set inputs [all_inputs -no_clocks]

# Inputs, resets included
set_input_delay -clock clk -reference_pin $reference -max $input_max $inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Outputs
set_output_delay -clock clk -reference_pin $reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]
set_load 4 [all_outputs]
