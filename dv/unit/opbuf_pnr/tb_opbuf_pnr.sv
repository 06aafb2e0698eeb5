// Operand buffer unit test at the pnr size
module tb_opbuf_pnr;
  tb_opbuf u_tb ();
endmodule
