// Weight decoder unit test at full size
module tb_wdec;
  wdec_bench u_bench ();
endmodule
