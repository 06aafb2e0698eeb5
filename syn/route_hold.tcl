# Hold repair on the routed wires, between the flow's routing and fill steps
# Hold is repaired on estimated wires in CTS and after global routing, and the routed
# clock and data wires can take more than the margin back at RAM data pins. We extract
# the routed unit and, where hold is below the margin, repair it to that margin and
# route again. The Makefile runs the three steps (BNP_ROUTE_HOLD_STEP) as processes of
# their own, so that the second detailed routing carries neither the timer nor the
# parasitics of the repair.
#   repair  hold on the first routing and, below the margin, the repair, its
#           legalization and guides for the nets it touched (5_2_hold.odb)
#   route   detailed routing of those nets into 5_2_route.odb, with the first
#           routing kept as 5_2_route_first.odb
#   check   hold on the wires of the second routing
source $::env(SCRIPTS_DIR)/load.tcl
erase_non_stage_variables route

set hold_margin $::env(BNP_ROUTE_HOLD_MARGIN)
set step $::env(BNP_ROUTE_HOLD_STEP)
set results $::env(RESULTS_DIR)
set first $results/5_2_route_first.odb
set repaired $results/5_2_hold.odb
set clock_file $results/5_2_hold_clock.tcl

# Extraction rewrites the wires it reads and drops the router's patch shapes, and the
# router then no longer recognizes the wiring it keeps. So the unit is always extracted
# by a process of its own from its file, and no step writes a unit it has extracted.
proc routed_hold { odb } {
  set spef $::env(RESULTS_DIR)/5_2_hold.spef
  set script $::env(RESULTS_DIR)/5_2_hold_extract.tcl
  set out [open $script w]
  puts $out "read_db $odb"
  puts $out "define_process_corner -ext_model_index 0 X"
  puts $out "extract_parasitics -ext_model_file $::env(RCX_RULES)"
  puts $out "write_spef $spef"
  close $out
  exec $::env(OPENROAD_EXE) -no_init -no_splash -exit $script >@ stdout 2>@ stderr
  file delete $script

  # One read per corner, because a single read gives the second corner wrong cell delays
  foreach corner $::env(CORNERS) {
    read_spef -corner $corner $spef
  }
  file delete $spef
  return [sta::worst_slack -min]
}

# Encoded wiring of every clock net
proc clock_wires { block } {
  set wires [dict create]
  foreach net [$block getNets] {
    if { [$net getSigType] ne "CLOCK" } {
      continue
    }
    set wire [$net getWire]
    set code {}
    if { $wire != "NULL" } {
      lappend code [$wire length]
      for { set i 0 } { $i < [$wire count] } { incr i } {
        lappend code [$wire getOpcode $i] [$wire getData $i]
      }
    }
    dict set wires [$net getName] $code
  }
  return $wires
}

# Run time and peak memory of this process, for syn/report
proc step_done { step start } {
  set status [open /proc/self/status]
  regexp -line {^VmHWM:\s+(\d+) kB} [read $status] -> peak
  close $status
  set seconds [expr { ([clock milliseconds] - $start) / 1000 }]
  puts [format "Hold step %s took %d:%02d:%02d, peak memory %d KB" $step \
    [expr { $seconds / 3600 }] [expr { $seconds / 60 % 60 }] [expr { $seconds % 60 }] $peak]
}

set start [clock milliseconds]

switch $step {
  repair {
    # A step run again reads the first routing, not a second one left by an earlier run
    set routed $results/5_2_route.odb
    if { [file exists $first] } {
      set routed $first
    }
    file delete -force $repaired $clock_file
    load_design [file tail $routed] 5_1_grt.sdc
    set block [ord::get_db_block]
    set_propagated_clock [all_clocks]

    set hold_worst [routed_hold $routed]
    puts "Hold WNS on the routed wires: [format %.1f $hold_worst] ps"
    if { $hold_worst < $hold_margin } {
      set out [open $clock_file w]
      puts $out [list set clock_before [clock_wires $block]]
      close $out

      # Repair with the clock sinks and buffers fixed
      set placed [dict create]
      foreach inst [$block getInsts] {
        dict set placed $inst [list [$inst getPlacementStatus] [[$inst getMaster] getName] \
          [$inst getLocation] [$inst getOrient]]
        foreach iterm [$inst getITerms] {
          set net [$iterm getNet]
          if { $net != "NULL" && [$net getSigType] eq "CLOCK" } {
            $inst setPlacementStatus FIRM
            break
          }
        }
      }
      log_cmd repair_timing -hold -hold_margin $hold_margin -verbose
      puts "Hold WNS after the repair: [format %.1f [sta::worst_slack -min]] ps"
      log_cmd detailed_placement

      # Nets of the new buffers, and of every cell resized or moved
      set touched [dict create]
      foreach inst [$block getInsts] {
        if { [dict exists $placed $inst] } {
          set before [dict get $placed $inst]
          $inst setPlacementStatus [lindex $before 0]
          set after [list [[$inst getMaster] getName] [$inst getLocation] [$inst getOrient]]
          if { [lrange $before 1 end] eq $after } {
            continue
          }
        }
        foreach iterm [$inst getITerms] {
          set net [$iterm getNet]
          if { $net != "NULL" && ![$net isSpecial] } {
            dict set touched $net 1
          }
        }
      }

      # Guides for those nets only, as global routing skips a net that has wires
      set clock_touched 0
      foreach net [dict keys $touched] {
        if { [$net getSigType] eq "CLOCK" } {
          incr clock_touched
        }
        set wire [$net getWire]
        if { $wire != "NULL" } {
          odb::dbWire_destroy $wire
        }
      }
      puts "Second routing: [dict size $touched] nets, $clock_touched of them clock nets"
      log_cmd global_route -congestion_iterations 30 -congestion_report_iter_step 5 -verbose
      write_db $repaired
    }
  }

  route {
    load_design [file tail $repaired] 5_1_grt.sdc
    set block [ord::get_db_block]
    source $clock_file

    set route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
      -output_maze $results/maze.log -verbose 1]
    append_env_var route_args dbProcessNode -db_process_node 1
    append_env_var route_args OR_SEED -or_seed 1
    append_env_var route_args OR_K -or_k 1
    append_env_var route_args VIA_IN_PIN_MIN_LAYER -via_in_pin_bottom_layer 1
    append_env_var route_args VIA_IN_PIN_MAX_LAYER -via_in_pin_top_layer 1
    append_env_var route_args DISABLE_VIA_GEN -disable_via_gen 0
    append_env_var route_args REPAIR_PDN_VIA_LAYER -repair_pdn_vias 1
    append_env_var route_args DETAILED_ROUTE_END_ITERATION -droute_end_iter 1
    log_cmd detailed_route {*}$route_args
    if { ![design_is_routed] } {
      error "The second routing left unrouted nets."
    }

    # Clock nets changed, and their change in wire length
    set moved 0
    set length 0
    set clock_after [clock_wires $block]
    dict for {name code} $clock_before {
      set after {0}
      if { [dict exists $clock_after $name] } {
        set after [dict get $clock_after $name]
      }
      if { $after ne $code } {
        incr moved
        incr length [expr { abs([lindex $after 0] - [lindex $code 0]) }]
      }
    }
    set micron [$block getDbUnitsPerMicron]
    puts "Clock nets whose wires moved in the second routing: $moved of\
      [dict size $clock_before], [format %.2f [expr { double($length) / $micron }]] um"

    write_db $results/5_2_route_second.odb
    if { ![file exists $first] } {
      file rename $results/5_2_route.odb $first
    }
    file rename -force $results/5_2_route_second.odb $results/5_2_route.odb
  }

  check {
    load_design 5_2_route.odb 5_1_grt.sdc
    set_propagated_clock [all_clocks]
    puts "Hold WNS after the second routing:\
      [format %.1f [routed_hold $results/5_2_route.odb]] ps"
  }

  default {
    error "route_hold: unknown step $step"
  }
}

step_done $step $start
