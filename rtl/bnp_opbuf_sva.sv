// Operand buffer checker, bound into every bnp_opbuf
module bnp_opbuf_sva
  import bnp_pkg::*;
#(
    parameter int REQS = 8,
    parameter int REQ_CNT_W = 4,
    parameter int REQ_BEATS_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] slot_valid,
    input logic [1:0] slot_xh_held,
    input logic [1:0] slot_xh_half,
    input logic [1:0] slot_m_held,
    input logic [1:0] slot_m_half,
    input logic [1:0][TAG_W-1:0] slot_tag,
    input logic [1:0] slot_drop,
    input logic head,
    input logic [1:0] half_busy,
    input logic [1:0] half_open,
    input logic claim_now,
    input logic claim_half,
    input logic start_now,
    input logic start_half,
    input logic [REQ_CNT_W-1:0] req_count,
    input logic [REQ_BEATS_W-1:0] beat_index,
    input logic [REQ_BEATS_W-1:0] head_beats_m1,
    input logic beat_valid,
    input logic beat_last,
    input logic req_valid,
    input logic req_ready,
    input logic [AXI_LEN_W-1:0] req_beats_m1,
    input logic land_write,
    input logic land_half,
    input logic mt_write,
    input logic mt_half,
    input logic rd_valid,
    input logic rd_half,
    input logic gate_ready,
    input logic gate_half,
    input logic proj_ready,
    input logic proj_half,
    input logic mwr_valid,
    input logic [TAG_W-1:0] mwr_tag
);

  // Request bookkeeping
  a_req_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_count <= REQ_CNT_W'(REQS));

  a_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid |-> req_beats_m1 < 8'(1 << REQ_BEATS_W));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> req_count != '0);

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid |-> (beat_last == (beat_index == head_beats_m1)));

  // Half allocation
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_now |-> !half_busy[claim_half]);

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_now |-> half_open[start_half]);

  a_xh_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (slot_valid == 2'b11) && (slot_xh_held == 2'b11) |->
                   slot_xh_half[0] != slot_xh_half[1]);

  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_own_halves_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid[s] && slot_xh_held[s] && slot_m_held[s] |->
                     slot_xh_half[s] != slot_m_half[s]);

    a_no_load_into_claimed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     land_write && slot_valid[s] && slot_m_held[s] |-> land_half != slot_m_half[s]);

    a_no_mt_into_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mt_write && slot_valid[s] && slot_xh_held[s] |-> mt_half != slot_xh_half[s]);
  end

  // Bank port use
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   land_write && mt_write |-> land_half != mt_half);

  a_no_read_while_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_valid && land_write |-> rd_half != land_half);

  a_no_read_while_mt :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && mt_write |-> rd_half != mt_half);

  a_read_ready_half :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_valid |-> (gate_ready && (rd_half == gate_half)) ||
                                (proj_ready && (rd_half == proj_half)) ||
                                $past(
      gate_ready && (rd_half == gate_half)
  ) || $past(
      proj_ready && (rd_half == proj_half)
  ));

  a_mt_has_half :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mwr_valid && slot_valid[head] && !slot_drop[head] &&
                   (mwr_tag == slot_tag[head]) |-> slot_m_held[head]);

endmodule

bind bnp_opbuf bnp_opbuf_sva #(
    .REQS(REQS),
    .REQ_CNT_W(REQ_CNT_W),
    .REQ_BEATS_W(REQ_BEATS_W)
) u_opbuf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid),
    .slot_xh_held(slot_xh_held),
    .slot_xh_half(slot_xh_half),
    .slot_m_held(slot_m_held),
    .slot_m_half(slot_m_half),
    .slot_tag(slot_tag),
    .slot_drop(slot_drop),
    .head(head),
    .half_busy(half_busy),
    .half_open(half_open),
    .claim_now(claim_now),
    .claim_half(claim_half),
    .start_now(start_now),
    .start_half(start_half),
    .req_count(req_count),
    .beat_index(beat_index),
    .head_beats_m1(req_head.beats_m1),
    .beat_valid(op_rd.beat_valid),
    .beat_last(op_rd.beat_last),
    .req_valid(op_rd.req_valid),
    .req_ready(op_rd.req_ready),
    .req_beats_m1(op_rd.req.beats_m1),
    .land_write(land_write),
    .land_half(land_half),
    .mt_write(mt_write),
    .mt_half(mt_half),
    .rd_valid(rd.rd_valid),
    .rd_half(rd.rd_half),
    .gate_ready(rd.gate_ready),
    .gate_half(rd.gate_half),
    .proj_ready(rd.proj_ready),
    .proj_half(rd.proj_half),
    .mwr_valid(mwr.valid),
    .mwr_tag(mwr.tag)
);
