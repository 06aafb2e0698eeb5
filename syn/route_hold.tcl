# Hold repair on the routed wires, run after detailed routing
# Hold is first repaired after global routing on estimated wires, and the routed clock
# and data wires can take more than the margin back at RAM data pins. We extract the
# routed unit and repair hold to the same margin. The detailed router cannot fit the
# added buffers into finished wiring, so when there are any, the signal wiring is
# removed and the unit is routed again, global and detailed. It is sourced inside
# detailed routing, whose arguments it reuses.
set hold_margin $::env(BNP_ROUTE_HOLD_MARGIN)
set hold_spef $::env(RESULTS_DIR)/5_2_route_hold.spef
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $hold_spef
read_spef $hold_spef
file delete $hold_spef

set hold_worst [sta::worst_slack -min]
puts "Hold WNS on the routed wires: [format %.1f $hold_worst] ps"
if { $hold_worst < $hold_margin } {
  log_cmd repair_timing -hold -hold_margin $hold_margin -verbose
  log_cmd detailed_placement

  # Route again
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] } {
      continue
    }
    set wire [$net getWire]
    if { $wire != "NULL" } {
      odb::dbWire_destroy $wire
    }
  }
  log_cmd global_route -congestion_iterations 30 -congestion_report_iter_step 5 -verbose
  log_cmd detailed_route {*}$::all_args
}
