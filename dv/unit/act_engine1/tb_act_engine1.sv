// The activation unit bench at full size as row engine 1.
module tb_act_engine1;
  tb_act #(.ENGINE(1)) tb ();
endmodule
