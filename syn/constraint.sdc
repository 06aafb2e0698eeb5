# Besra-NPU timing constraints, ASAP7 units (ps, fF)
current_design $::env(DESIGN_NAME)

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# External budgets
# The AXI fabric and the reset synchronizer sit on clk outside the block, and max
# delays give them 30% of the cycle. The min input delay is the earliest change that a
# sender makes at the fast corner: its fastest flop (DFFHQNx1) through the input
# driver (BUFx2) reaches a flop's D pin 44.86 ps after the clock, and STA adds the
# driver's delay above zero load (0.84 ps at that pin) to the input delay, so 44 ps is
# the latest whole picosecond that credits no later change (make min-launch checks
# it). Every output is held for the same 44 ps, so where two units meet, the hold that
# one output is held to is exactly the other's input credit. 44 ps also covers the
# largest hold time of the flops that synthesis maps to (33.8 ps) where the AXI fabric
# takes an output.
set input_max [expr {0.3 * $clk_period}]
set input_min 44
set output_max [expr {0.3 * $clk_period}]
set output_min [expr {-$input_min}]

# Port reference
# Port delays are taken from the clock at a flop of the unit's own tree, because the
# flops that launch and capture them in the neighbouring units hang on the same
# balanced tree and see the same insertion delay at each corner. The first flop by
# name is taken, never a RAM's or a block's clock pin, which can sit well off the
# flops' tap.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[get_property $pin lib_pin_name] eq "CLK"} {
    lappend clock_pins [list [get_full_name $pin] $pin]
  }
}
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
