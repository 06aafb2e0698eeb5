// The activation unit test in the pnr build.
module tb_act_pnr;
  tb_act tb ();
endmodule
