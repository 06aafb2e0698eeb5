// The cell update test in the pnr build.
module tb_cell_pnr;
  tb_cell tb ();
endmodule
