// The cell update bench at full size as row engine 1.
module tb_cell_engine1;
  tb_cell #(.ENGINE(1)) tb ();
endmodule
