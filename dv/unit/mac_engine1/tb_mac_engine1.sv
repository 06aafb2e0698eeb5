// MAC array unit test at full size as row engine 1
module tb_mac_engine1;
  mac_bench #(
      .NAME  ("mac_engine1"),
      .ENGINE(1)
  ) u_bench ();
endmodule
