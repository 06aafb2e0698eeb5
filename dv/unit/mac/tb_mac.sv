// MAC array unit test at full size
module tb_mac;
  mac_bench #(.NAME("mac")) u_bench ();
endmodule
