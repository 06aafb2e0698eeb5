// Simulation model of the fakeregfile_64x64 macro, 1R1W with a write mask
module fakeregfile_64x64 (
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  localparam WIDTH = 64;
  localparam DEPTH = 64;

  // Words start unknown and only a write defines them
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // The last edge of each port, to find a read and a write of one word on the same edge
  time read_time = -1;
  reg [5:0] read_addr;
  time write_time = -1;
  reg [5:0] write_addr;

  function same_word(input [5:0] a, input [5:0] b);
    same_word = (^a === 1'bx) || (^b === 1'bx) || (a == b);
  endfunction

  // The Liberty view gives no result for a read of the word written on the same edge,
  // so that read returns unknown data. Either port's block may run first on a shared
  // clock, so each one checks the other's record of the current edge.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      write_time = $time;
      write_addr = waddr_in;
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end else begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end
      if (read_time == $time && same_word(read_addr, waddr_in)) begin
        rdata_out <= {WIDTH{1'bx}};
        $display("ERROR fakeregfile_64x64 %m: read and write of word %0d on one edge", waddr_in);
      end
    end
  end

  // A cycle without a read leaves the output unknown, as the platform's other 1R1W
  // view does, and so does an unknown enable or address.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      read_time = $time;
      read_addr = raddr_in;
      if (write_time == $time && same_word(write_addr, raddr_in)) begin
        rdata_out <= {WIDTH{1'bx}};
        $display("ERROR fakeregfile_64x64 %m: read and write of word %0d on one edge", raddr_in);
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      if (ren_in !== 1'b0) begin
        read_time = $time;
        read_addr = 6'bx;
      end
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
