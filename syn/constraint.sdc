# Besra-NPU timing constraints, ASAP7 units (ps, fF)
current_design $::env(DESIGN_NAME)

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# External budgets
# The AXI fabric and the reset synchronizer sit on clk outside the block, and max
# delays give them 30% of the cycle. Min delays come from the fast corner's fastest
# arcs at their lightest load and slew: a flop's CLK to Q (DFFHQNx1, 32.2 ps) and the
# input driver (BUFx2, 12.8 ps), which STA credits only for its load. So an input
# changes no earlier than 45 ps, and every output is held until 45 ps. Where two
# units meet, the hold that one's output is held to is then exactly what the other's
# input is credited with. 45 ps also covers the largest hold time of the library's
# flops (34.6 ps) where the AXI fabric takes an output.
set input_max [expr {0.3 * $clk_period}]
set input_min 45
set output_max [expr {0.3 * $clk_period}]
set output_min [expr {-$input_min}]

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
