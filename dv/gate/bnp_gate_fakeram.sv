// Simulation model of the platform's one-port fakeram macros
module bnp_gate_fakeram #(
    parameter WIDTH = 256,
    parameter DEPTH = 64,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  // Words start unknown and only a write defines them
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // An unknown enable, write enable or address spoils what it could have touched, so an
  // unknown control reaching the macro shows up as unknown read data.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {WIDTH{1'bx}} : mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b1) rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem[addr_in] <= wd_in;
        end else begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
