// MAC array unit test at pnr size as row engine 1
module tb_mac_engine1_pnr;
  mac_bench #(
      .NAME  ("mac_engine1_pnr"),
      .ENGINE(1)
  ) u_bench ();
endmodule
