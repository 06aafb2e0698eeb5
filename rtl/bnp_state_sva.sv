// State manager checker, bound into every bnp_state
module bnp_state_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic rd_req_valid,
    input logic rd_req_ready,
    input dma_req_t rd_req,
    input logic rd_beat_valid,
    input logic [3:0] rd_req_count,
    input logic [7:0] credit,
    input logic [1:0][7:0] slot_buffered,

    input logic wr_req_valid,
    input logic wr_req_ready,
    input dma_req_t wr_req,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [AXI_DATA_W-1:0] wr_data,
    input logic [AXI_STRB_W-1:0] wr_strb,
    input logic wr_data_last,
    input logic wr_resp_valid,
    input logic [4:0] inflight,
    input logic [2:0][6:0] ring_fill,
    input logic [2:0] seal,
    input logic [2:0] sealed_pop,
    input logic [2:0][2:0] sealed_count,

    input logic col_valid,
    input logic col_ready,
    input logic col_hold_valid,
    input logic col_stage_free,

    input logic cstate_valid,
    input logic cstate_ready,
    input logic [TAG_W-1:0] cstate_tag,
    input logic [COL_W-1:0] cstate_cell,
    input logic [CHUNK_W-1:0] cstate_chunk,
    input logic cstate_drop
);

  // Only the first record beat is kept when it covers every stream
  localparam int KEEP_SHIFT = (STREAMS > 32) ? 0 : 1;

  // Cell-record reads: room reserved for every beat requested
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));

  a_rd_req_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid |-> credit >= ((8'(rd_req.beats_m1) + 8'd1) >> KEEP_SHIFT));

  a_rd_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat_valid |-> rd_req_count != '0);

  a_ring_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   9'(credit) + 9'(slot_buffered[0]) + 9'(slot_buffered[1]) <= 9'd128);

  // Writes
  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));

  a_wr_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_req_valid |-> wr_req.beats_m1 < 8'd16 && wr_req.slot_valid);

  a_wr_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_data_valid && !wr_data_ready |=>
                   wr_data_valid && $stable(
      wr_data
  ) && $stable(
      wr_strb
  ) && $stable(
      wr_data_last
  ));

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 5'd16);

  // Column intake: the hold register takes a column the stage cannot, and empties
  // into the stage as soon as it is free
  a_col_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_hold_valid && col_stage_free |=> !col_hold_valid);

  a_col_hold_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_valid && col_ready && !col_stage_free |=> col_hold_valid);

  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_resp_valid |-> inflight != '0);

  for (genvar d = 0; d < 3; d++) begin : g_dest
    a_ring_fill :
    assert property (@(posedge clk) disable iff (!rst_n) ring_fill[d] <= 7'd64);

    a_sealed_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     seal[d] |-> (sealed_count[d] != 3'd4) || sealed_pop[d]);

    a_sealed_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) sealed_pop[d] |-> sealed_count[d] != '0);
  end

  // Records hold until taken, unless their step is dropped
  a_cstate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cstate_valid && !cstate_ready |=>
                   (cstate_valid && $stable(
      cstate_tag
  ) && $stable(
      cstate_cell
  ) && $stable(
      cstate_chunk
  )) || cstate_drop);

endmodule

bind bnp_state bnp_state_sva u_state_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_req_valid(st_rd.req_valid),
    .rd_req_ready(st_rd.req_ready),
    .rd_req(st_rd.req),
    .rd_beat_valid(st_rd.beat_valid),
    .rd_req_count(u_prefetch.req_count),
    .credit(u_prefetch.credit),
    .slot_buffered(u_prefetch.slot_buffered),
    .wr_req_valid(st_wr.req_valid),
    .wr_req_ready(st_wr.req_ready),
    .wr_req(st_wr.req),
    .wr_data_valid(st_wr.data_valid),
    .wr_data_ready(st_wr.data_ready),
    .wr_data(st_wr.data),
    .wr_strb(st_wr.strb),
    .wr_data_last(st_wr.data_last),
    .wr_resp_valid(st_wr.resp_valid),
    .inflight(u_writer.u_issue.inflight),
    .ring_fill(u_writer.ring_fill),
    .seal(u_writer.seal),
    .sealed_pop(u_writer.sealed_pop),
    .sealed_count(u_writer.sealed_count),
    .col_valid(col.valid),
    .col_ready(col.ready),
    .col_hold_valid(u_writer.hold_valid),
    .col_stage_free(u_writer.in_free),
    .cstate_valid(cstate.valid),
    .cstate_ready(cstate.ready),
    .cstate_tag(cstate.tag),
    .cstate_cell(cstate.cell_index),
    .cstate_chunk(cstate.chunk),
    .cstate_drop(u_prefetch.hold_valid && slot_drop[u_prefetch.hold_slot])
);
