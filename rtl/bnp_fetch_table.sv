// Descriptor table: one decoded layer entry per job slot and layer. Writes from the
// fetcher win the single port, and the scheduler's read waits for a free cycle.
module bnp_fetch_table
  import bnp_pkg::*;
  import bnp_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic write_valid,
    input logic [TABLE_ADDR_W-1:0] write_addr,
    input layer_entry_t write_entry,

    bnp_desc_if.owner desc
);
  logic [ TABLE_ADDR_W-1:0] addr;
  logic [LAYER_ENTRY_W-1:0] read_data;

  assign desc.rd_ready = !write_valid;
  assign addr = write_valid ? write_addr : {desc.rd_slot, desc.rd_layer};

  bnp_ram_1p #(
      .WIDTH(LAYER_ENTRY_W),
      .DEPTH(TABLE_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (write_valid || desc.rd_valid),
      .we   (write_valid),
      .addr (addr),
      .wdata(write_entry),
      .rdata(read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc.rd_data_valid <= 1'b0;
    end else begin
      desc.rd_data_valid <= desc.rd_valid && !write_valid;
    end
  end

  assign desc.rd_data = layer_entry_t'(read_data);

endmodule
