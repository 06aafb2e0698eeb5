# Besra-NPU timing constraints, ASAP7 units (ps, fF)
current_design $::env(DESIGN_NAME)

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# External budgets
# The AXI fabric and the reset synchronizer sit on clk outside the block. Max delays
# give them 30% of the cycle. Min delays are the earliest fast-corner launch on inputs
# and the receiving flop's hold time on outputs.
set input_max [expr {0.3 * $clk_period}]
set input_min 100
set output_max [expr {0.3 * $clk_period}]
set output_min -50

set inputs [all_inputs -no_clocks]

# Inputs, resets included
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_load 4 [all_outputs]

