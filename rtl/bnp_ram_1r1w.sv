// Two-port RAM wrapper: one write port and one read port, read data registered.
// Read data is defined only in the cycle after a read, and a read of the address
// written in the same cycle returns undefined data, so a user must never do either.
// With BNP_ASAP7_MACROS an array over 4,096 bits is tiled from the platform's
// fakeregfile_64x64 macros, which only a depth of 64 fits. Smaller arrays stay in flops.
module bnp_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 32
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

`ifdef BNP_ASAP7_MACROS
  localparam bit USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int TILE_W = 64;
    localparam int TILES = (WIDTH + TILE_W - 1) / TILE_W;

    logic [TILES*TILE_W-1:0] wide_wdata;
    logic [TILES*TILE_W-1:0] wide_rdata;

    assign wide_wdata = {{(TILES * TILE_W - WIDTH) {1'b0}}, wdata};
    assign rdata = wide_rdata[WIDTH-1:0];

    if (DEPTH == 64) begin : g_64
      for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(wide_rdata[tile*TILE_W+:TILE_W]),
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wide_wdata[tile*TILE_W+:TILE_W]),
            .wmask_in({TILE_W{1'b1}})
        );
      end
    end else begin : g_unsupported
      $error("bnp_ram_1r1w: no macro for depth %0d", DEPTH);
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
