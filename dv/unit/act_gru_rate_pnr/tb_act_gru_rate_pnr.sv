// The GRU rate test of the activation unit in the pnr build.
module tb_act_gru_rate_pnr;
  tb_act_gru_rate tb ();
endmodule
