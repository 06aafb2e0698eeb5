// The activation unit bench in the pnr build as row engine 1.
module tb_act_engine1_pnr;
  tb_act #(.ENGINE(1)) tb ();
endmodule
