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

    input logic head,
    input logic [1:0] slot_valid,
    input logic [1:0] slot_new,
    input logic [1:0] slot_drop,
    input logic [1:0][TAG_W-1:0] slot_tag,
    input logic [1:0][DIM_W-1:0] slot_gate_units,
    input logic [1:0][DIM_W-1:0] slot_proj_units,

    input logic [ENGINES-1:0] col_valid,
    input logic [ENGINES-1:0] col_ready,
    input logic [ENGINES-1:0][TAG_W-1:0] col_tag,
    input logic [ENGINES-1:0] col_hold_valid,
    input logic [ENGINES-1:0] col_hold_hit,
    input logic [ENGINES-1:0] col_hold_owner,
    input logic col_stage_free,
    input logic merge_valid,
    input logic [ENGINE_W-1:0] merge_engine,
    input logic merge_owner,
    input logic merge_last,
    input logic merge_own_last,

    input logic [ENGINES-1:0] cstate_valid,
    input logic [ENGINES-1:0] cstate_ready,
    input logic [ENGINES-1:0][TAG_W-1:0] cstate_tag,
    input logic [ENGINES-1:0][COL_W-1:0] cstate_cell,
    input logic [ENGINES-1:0][CHUNK_W-1:0] cstate_chunk,
    input logic [ENGINES-1:0] cstate_drop,
    input logic [1:0][DIM_W-1:0] slot_cells,
    input logic [1:0] slot_dealt,
    input logic [1:0] slot_read_idle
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

  // Column intake: a live column taken from an engine is merged at once or waits in
  // that engine's hold register, and leaves the hold only by the merge or a drop
  logic merge_take;
  logic [ENGINES-1:0] col_live;
  logic [ENGINES-1:0] hold_live;

  assign merge_take = merge_valid && col_stage_free;

  for (genvar e = 0; e < ENGINES; e++) begin : g_intake
    logic [1:0] hit;
    for (genvar s = 0; s < 2; s++) begin : g_hit
      assign hit[s] = slot_valid[s] && (slot_tag[s] == col_tag[e]) && !slot_drop[s];
    end
    assign col_live[e]  = hit != '0;
    assign hold_live[e] = col_hold_valid[e] && col_hold_hit[e] && !slot_drop[col_hold_owner[e]];

    a_col_ready_flop :
    assert property (@(posedge clk) disable iff (!rst_n) col_ready[e] == !col_hold_valid[e]);

    a_col_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     col_valid[e] && col_ready[e] && col_live[e] &&
                     !(merge_take && (merge_engine == ENGINE_W'(e))) |=> col_hold_valid[e]);

    a_hold_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     hold_live[e] && !(merge_take && (merge_engine == ENGINE_W'(e))) |=>
                     col_hold_valid[e]);
  end

  // Dealt order, kept here with counters of our own: per step and phase, unit u comes
  // from engine u mod ENGINES, the phase ends after its last unit, and a step's columns
  // start only when every older live step has all of its units through
  logic [1:0][DIM_W-1:0] seen_unit;
  logic [1:0] seen_proj;
  logic [1:0] seen_all;
  logic [DIM_W-1:0] take_unit;
  logic [DIM_W-1:0] take_units;
  logic take_proj;
  logic take_final;
  logic take_end;
  logic take_own_last;

  assign take_unit = seen_unit[merge_owner];
  assign take_proj = seen_proj[merge_owner];
  assign take_units = take_proj ? slot_proj_units[merge_owner] : slot_gate_units[merge_owner];
  assign take_end = (take_unit + 1'b1 == take_units);
  assign take_final = take_proj || (slot_proj_units[merge_owner] == '0);
  assign take_own_last = (take_unit + DIM_W'(ENGINES) >= take_units) &&
      (take_proj || !engine_has_units(
      slot_proj_units[merge_owner], int'(merge_engine)
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_unit <= '0;
      seen_proj <= '0;
      seen_all  <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (merge_take && (merge_owner == 1'(s))) begin
          if (take_end && take_final) begin
            seen_all[s] <= 1'b1;
          end else if (take_end) begin
            seen_unit[s] <= '0;
            seen_proj[s] <= 1'b1;
          end else begin
            seen_unit[s] <= seen_unit[s] + 1'b1;
          end
        end
        if (slot_new[s]) begin
          seen_unit[s] <= '0;
          seen_proj[s] <= 1'b0;
          seen_all[s]  <= 1'b0;
        end
      end
    end
  end

  a_merge_live :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> slot_valid[merge_owner] && !slot_drop[merge_owner] &&
                   !seen_all[merge_owner]);

  a_merge_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> merge_engine == ENGINE_W'(take_unit));

  a_merge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) merge_take |-> take_unit < take_units);

  a_merge_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take && (merge_owner != head) |->
                   !slot_valid[head] || slot_drop[head] || seen_all[head]);

  a_merge_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> merge_last == (take_end && take_final));

  a_engine_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_take |-> merge_own_last == take_own_last);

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

  // Records dealt: each engine sees only the cells of its own units, chunk after chunk,
  // and the next of its cells after the last chunk. A step's first record is cell e.
  for (genvar e = 0; e < ENGINES; e++) begin : g_deal
    logic handoff;
    logic last_valid;
    logic [TAG_W-1:0] last_tag;
    logic [COL_W-1:0] last_cell;
    logic [CHUNK_W-1:0] last_chunk;
    logic step_start;
    logic same_record;
    logic next_record;

    assign handoff = cstate_valid[e] && cstate_ready[e];
    assign step_start = (cstate_cell[e] == COL_W'(e)) && (cstate_chunk[e] == '0);
    assign same_record = last_valid && (cstate_tag[e] == last_tag) &&
        (cstate_cell[e] == last_cell) && (32'(cstate_chunk[e]) == 32'(last_chunk) + 1);
    assign next_record = last_valid && (cstate_tag[e] == last_tag) &&
        (32'(last_chunk) == ACT_CHUNKS - 1) && (cstate_chunk[e] == '0) &&
        (cstate_cell[e] == last_cell + COL_W'(ENGINES));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_valid <= 1'b0;
      end else if (handoff) begin
        last_valid <= 1'b1;
        last_tag   <= cstate_tag[e];
        last_cell  <= cstate_cell[e];
        last_chunk <= cstate_chunk[e];
      end
    end

    a_deal_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cstate_valid[e] |-> ENGINE_W'(cstate_cell[e]) == ENGINE_W'(e));

    a_deal_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     handoff |-> step_start || same_record || next_record);

    // Per queue slot, as the deal proof counts them: the k-th record of a step handed to
    // engine e is cell e + k * ENGINES, chunk after chunk, none of a younger step while
    // the older live step has own records left, and a step dealt with nothing of it left
    // in the prefetch has handed over every own record
    logic [1:0] hit;
    logic [1:0][DIM_W:0] records;
    logic [1:0][CHUNK_W-1:0] chunks;
    logic [1:0][DIM_W:0] own_total;

    for (genvar s = 0; s < 2; s++) begin : g_slot
      assign hit[s] = slot_valid[s] && !slot_drop[s] && (slot_tag[s] == cstate_tag[e]);
      assign own_total[s] = ((DIM_W + 1)'(slot_cells[s]) + (DIM_W + 1)'(ENGINES - 1 - e)) >>
          ENGINE_W;

      always_ff @(posedge clk) begin
        if (!rst_n || slot_new[s]) begin
          records[s] <= '0;
          chunks[s]  <= '0;
        end else if (handoff && hit[s]) begin
          if (32'(chunks[s]) == ACT_CHUNKS - 1) begin
            records[s] <= records[s] + 1'b1;
            chunks[s]  <= '0;
          end else begin
            chunks[s] <= chunks[s] + 1'b1;
          end
        end
      end

      a_deal_count :
      assert property (@(posedge clk) disable iff (!rst_n)
                       handoff && hit[s] |->
                       records[s] < own_total[s] &&
                       (DIM_W + 1)'(cstate_cell[e]) ==
                       (records[s] << ENGINE_W) + (DIM_W + 1)'(e) &&
                       cstate_chunk[e] == chunks[s]);

      a_deal_step_order :
      assert property (@(posedge clk) disable iff (!rst_n)
                       handoff && hit[s] && head != 1'(s) |->
                       !slot_valid[head] || slot_drop[head] || records[head] == own_total[head]);

      a_deal_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
                       slot_valid[s] && !slot_drop[s] && slot_dealt[s] && slot_read_idle[s] |->
                       records[s] == own_total[s] && chunks[s] == '0);
    end

    a_deal_live :
    assert property (@(posedge clk) disable iff (!rst_n) cstate_valid[e] |-> hit != '0);

    // Records hold until taken, unless their step is dropped
    a_cstate_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cstate_valid[e] && !cstate_ready[e] |=>
                     (cstate_valid[e] && $stable(
        cstate_tag[e]
    ) && $stable(
        cstate_cell[e]
    ) && $stable(
        cstate_chunk[e]
    )) || cstate_drop[e]);
  end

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
    .head(head),
    .slot_valid(slot_valid),
    .slot_new(slot_new),
    .slot_drop(slot_drop),
    .slot_tag(slot_tag),
    .slot_gate_units(slot_gate_units),
    .slot_proj_units(slot_proj_units),
    .col_valid(u_writer.u_merge.in_valid),
    .col_ready(u_writer.u_merge.in_ready),
    .col_tag(u_writer.u_merge.in_tag),
    .col_hold_valid(u_writer.u_merge.hold_valid),
    .col_hold_hit(u_writer.u_merge.hold_hit),
    .col_hold_owner(u_writer.u_merge.hold_owner),
    .col_stage_free(u_writer.in_free),
    .merge_valid(u_writer.merge_valid),
    .merge_engine(u_writer.merge_engine),
    .merge_owner(u_writer.merge_owner),
    .merge_last(u_writer.merge_last),
    .merge_own_last(u_writer.merge_own_last),
    .cstate_valid(u_prefetch.deal_valid),
    .cstate_ready(u_prefetch.deal_ready),
    .cstate_tag(u_prefetch.deal_tag),
    .cstate_cell(u_prefetch.deal_cell),
    .cstate_chunk(u_prefetch.deal_chunk),
    .cstate_drop(u_prefetch.deal_drop),
    .slot_cells(slot_cells),
    .slot_dealt(slot_dealt),
    .slot_read_idle(slot_read_idle)
);
