// Unit test at the pnr size
module tb_contain_pnr;
  tb_contain u_tb ();
endmodule
