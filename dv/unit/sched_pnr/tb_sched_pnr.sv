// Unit test at the pnr size
module tb_sched_pnr;
  tb_sched u_tb ();
endmodule
