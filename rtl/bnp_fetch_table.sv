// Descriptor table: one decoded layer entry per job slot and layer, kept in two
// one-port RAMs that are read together. The descriptor fields of a layer are written
// after its checks and the sums at the end of the layer pipeline. Writes win the port,
// and the scheduler's read waits for a cycle in which neither RAM can be written.
module bnp_fetch_table
  import bnp_pkg::*;
  import bnp_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic fields_write_busy,
    input logic fields_write_valid,
    input logic [TABLE_ADDR_W-1:0] fields_write_addr,
    input layer_fields_t fields_write_data,

    input logic sums_write_valid,
    input logic [TABLE_ADDR_W-1:0] sums_write_addr,
    input layer_sums_t sums_write_data,

    bnp_desc_if.owner desc
);
  // The RAMs are padded up to the smallest macro depth, so that the table is a macro
  // at the proof size as well, rather than flops.
  localparam int MACRO_MIN_DEPTH = 64;
  localparam int RAM_DEPTH = (TABLE_DEPTH < MACRO_MIN_DEPTH) ? MACRO_MIN_DEPTH : TABLE_DEPTH;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int FIELDS_W = $bits(layer_fields_t);
  localparam int SUMS_W = $bits(layer_sums_t);

  logic read_enable;
  logic [TABLE_ADDR_W-1:0] read_addr;
  logic [TABLE_ADDR_W-1:0] fields_addr;
  logic [TABLE_ADDR_W-1:0] sums_addr;
  logic [FIELDS_W-1:0] fields_rdata;
  logic [SUMS_W-1:0] sums_rdata;
  layer_fields_t fields;
  layer_sums_t sums;

  assign desc.rd_ready = !fields_write_busy && !sums_write_valid;
  assign read_enable = desc.rd_valid && desc.rd_ready;
  assign read_addr = {desc.rd_slot, desc.rd_layer};
  assign fields_addr = fields_write_busy ? fields_write_addr : read_addr;
  assign sums_addr = sums_write_valid ? sums_write_addr : read_addr;

  bnp_ram_1p #(
      .WIDTH(FIELDS_W),
      .DEPTH(RAM_DEPTH)
  ) u_fields (
      .clk  (clk),
      .en   (fields_write_valid || read_enable),
      .we   (fields_write_valid),
      .addr (RAM_ADDR_W'(fields_addr)),
      .wdata(fields_write_data),
      .rdata(fields_rdata)
  );

  bnp_ram_1p #(
      .WIDTH(SUMS_W),
      .DEPTH(RAM_DEPTH)
  ) u_sums (
      .clk  (clk),
      .en   (sums_write_valid || read_enable),
      .we   (sums_write_valid),
      .addr (RAM_ADDR_W'(sums_addr)),
      .wdata(sums_write_data),
      .rdata(sums_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc.rd_data_valid <= 1'b0;
    end else begin
      desc.rd_data_valid <= read_enable;
    end
  end

  // Entry
  assign fields = layer_fields_t'(fields_rdata);
  assign sums   = layer_sums_t'(sums_rdata);

  always_comb begin
    desc.rd_data.ltype = fields.ltype;
    desc.rd_data.gate_fmt = fields.gate_fmt;
    desc.rd_data.proj_fmt = fields.proj_fmt;
    desc.rd_data.fc_act = fields.fc_act;
    desc.rd_data.in_width = fields.in_width;
    desc.rd_data.rec_width = fields.rec_width;
    desc.rd_data.out_width = fields.out_width;
    desc.rd_data.cells = fields.cells;
    desc.rd_data.proj = fields.proj;
    desc.rd_data.gate_rows = fields.gate_rows;
    desc.rd_data.k_x = fields.k_x;
    desc.rd_data.k_h = fields.k_h;
    desc.rd_data.k_p = fields.k_p;
    desc.rd_data.gate_wptr = fields.gate_wptr;
    desc.rd_data.gate_bptr = fields.gate_bptr;
    desc.rd_data.proj_wptr = fields.proj_wptr;
    desc.rd_data.proj_bptr = fields.proj_bptr;
    desc.rd_data.x_base = sums.x_base;
    desc.rd_data.out_base = sums.out_base;
    desc.rd_data.h_base = sums.h_base;
    desc.rd_data.c_base = sums.c_base;
    desc.rd_data.gate_rq = fields.gate_rq;
    desc.rd_data.proj_rq = fields.proj_rq;
    desc.rd_data.out_rq = fields.out_rq;
    desc.rd_data.charge = sums.charge;
    desc.rd_data.step_bytes = sums.step_bytes;
    desc.rd_data.is_last = fields.is_last;
  end

endmodule
