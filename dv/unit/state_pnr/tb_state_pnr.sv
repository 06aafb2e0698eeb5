// State manager unit test at the pnr size
module tb_state_pnr;
  tb_state u_tb ();
endmodule
