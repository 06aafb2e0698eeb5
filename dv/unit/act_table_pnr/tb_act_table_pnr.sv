// The exhaustive table test in the pnr build.
module tb_act_table_pnr;
  tb_act_table tb ();
endmodule
