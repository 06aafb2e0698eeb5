// Unit test at the pnr size
module tb_host_if_pnr;
  tb_host_if u_tb ();
endmodule
