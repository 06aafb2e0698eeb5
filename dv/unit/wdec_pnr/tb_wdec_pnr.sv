// Weight decoder unit test at pnr size
module tb_wdec_pnr;
  wdec_bench #(.NAME("wdec_pnr")) u_bench ();
endmodule
