// Simulation model of the fakeram7_64x256 macro
module fakeram7_64x256 (
    input            clk,
    input            ce_in,
    input            we_in,
    input  [5:0]     addr_in,
    input  [255:0]   wd_in,
    output [255:0]   rd_out
);

  bnp_gate_fakeram #(
      .WIDTH (256),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
