# Earliest change at a unit input against the minimum input delay, fast corner
set root [file dirname [file dirname [file normalize [info script]]]]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib
read_liberty $lib_dir/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz

set file [open $root/syn/constraint.sdc]
set sdc [read $file]
close $file
if {![regexp -line {^set input_min (\S+)$} $sdc -> input_min]} {
  puts "min-launch: no input_min in syn/constraint.sdc"
  exit 1
}

# A sending flop through the input driver, and the port that STA models from the input
# delay and the driving cell, each into one and into four flop inputs
set out [file tempfile netlist min_launch.v]
puts $out {module min_launch(input clk, input d, input port1, input port4);
  wire q1, q4, sent1, sent4;
  DFFHQNx1_ASAP7_75t_R launch1 (.CLK(clk), .D(d), .QN(q1));
  BUFx2_ASAP7_75t_R drive1 (.A(q1), .Y(sent1));
  DFFHQNx1_ASAP7_75t_R launch4 (.CLK(clk), .D(d), .QN(q4));
  BUFx2_ASAP7_75t_R drive4 (.A(q4), .Y(sent4));
  DFFHQNx1_ASAP7_75t_R chain1 (.CLK(clk), .D(sent1), .QN());
  DFFHQNx1_ASAP7_75t_R port1_0 (.CLK(clk), .D(port1), .QN());
  DFFHQNx1_ASAP7_75t_R chain4_0 (.CLK(clk), .D(sent4), .QN());
  DFFHQNx1_ASAP7_75t_R port4_0 (.CLK(clk), .D(port4), .QN());
  DFFHQNx1_ASAP7_75t_R chain4_1 (.CLK(clk), .D(sent4), .QN());
  DFFHQNx1_ASAP7_75t_R port4_1 (.CLK(clk), .D(port4), .QN());
  DFFHQNx1_ASAP7_75t_R chain4_2 (.CLK(clk), .D(sent4), .QN());
  DFFHQNx1_ASAP7_75t_R port4_2 (.CLK(clk), .D(port4), .QN());
  DFFHQNx1_ASAP7_75t_R chain4_3 (.CLK(clk), .D(sent4), .QN());
  DFFHQNx1_ASAP7_75t_R port4_3 (.CLK(clk), .D(port4), .QN());
endmodule}
close $out
read_verilog $netlist
file delete $netlist
link_design min_launch

create_clock -name clk -period 2500 [get_ports clk]
set_clock_transition 5 [get_clocks clk]
set_input_delay -clock clk 0 [get_ports d]
set_input_delay -clock clk -min $input_min [get_ports {port1 port4}]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports {port1 port4}]

proc earliest {pin} {
  set path_end [find_timing_paths -path_delay min -to $pin]
  return [get_property [lindex [get_property $path_end points] end] arrival]
}
set status 0
foreach {fanout sent port} {1 chain1/D port1_0/D 4 chain4_0/D port4_0/D} {
  set chain [earliest [get_pins $sent]]
  set model [earliest [get_pins $port]]
  puts [format "min-launch: fanout %d, flop through driver %.2f ps, port model %.2f ps" $fanout $chain $model]
  if {$model > $chain} {
    puts "min-launch: the minimum input delay of $input_min ps credits a later change than a sender makes"
    set status 1
  }
}
exit $status
