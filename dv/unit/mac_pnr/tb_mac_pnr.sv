// MAC array unit test at pnr size
module tb_mac_pnr;
  mac_bench #(.NAME("mac_pnr")) u_bench ();
endmodule
