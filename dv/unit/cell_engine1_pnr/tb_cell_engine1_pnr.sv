// The cell update bench in the pnr build as row engine 1.
module tb_cell_engine1_pnr;
  tb_cell #(.ENGINE(1)) tb ();
endmodule
