// One-port RAM wrapper: one read or one write per cycle, read data registered.
// With BNP_ASAP7_MACROS the array is tiled from the platform's fakeram macros, except
// below the smallest macro depth, which only the proof size has and which is left to
// flops. Otherwise it is a behavioral model. Read data is undefined until first written.
module bnp_ram_1p #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef BNP_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH >= 64;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int TILE_W = (DEPTH == 128) ? 64 : 256;
    localparam int TILES = (WIDTH + TILE_W - 1) / TILE_W;

    logic [TILES*TILE_W-1:0] wide_wdata;
    logic [TILES*TILE_W-1:0] wide_rdata;

    assign wide_wdata = {{(TILES * TILE_W - WIDTH) {1'b0}}, wdata};
    assign rdata = wide_rdata[WIDTH-1:0];

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (DEPTH == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(en),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wide_wdata[tile*TILE_W+:TILE_W]),
            .rd_out(wide_rdata[tile*TILE_W+:TILE_W])
        );
      end else if (DEPTH == 128) begin : g_128
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(en),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wide_wdata[tile*TILE_W+:TILE_W]),
            .rd_out(wide_rdata[tile*TILE_W+:TILE_W])
        );
      end else if (DEPTH == 256) begin : g_256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(en),
            .we_in(we),
            .addr_in(addr),
            .wd_in(wide_wdata[tile*TILE_W+:TILE_W]),
            .rd_out(wide_rdata[tile*TILE_W+:TILE_W])
        );
      end else begin : g_unsupported
        $error("bnp_ram_1p: no macro for depth %0d", DEPTH);
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
