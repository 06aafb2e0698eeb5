// Cell-record deal properties in forms that Yosys reads, for SymbiYosys
module bnp_state_deal_formal
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  head,
    input logic [1:0]            slot_valid,
    input logic [1:0]            slot_new,
    input logic [1:0]            slot_drop,
    input logic [1:0][TAG_W-1:0] slot_tag,
    input logic [1:0][DIM_W-1:0] slot_cells,
    input logic [1:0]            slot_dealt,
    input logic [1:0]            slot_read_idle,

    // Hand-off to the cell updates
    input logic [ENGINES-1:0]              deal_valid,
    input logic [ENGINES-1:0]              deal_ready,
    input logic [ENGINES-1:0][  TAG_W-1:0] deal_tag,
    input logic [ENGINES-1:0][  COL_W-1:0] deal_cell,
    input logic [ENGINES-1:0][CHUNK_W-1:0] deal_chunk,

    // Prefetch state for the inductive invariants
    input logic [        1:0][DIM_W-1:0] slot_cell,
    input logic                          fetch_valid,
    input logic                          fetch_owner,
    input logic [ENGINE_W-1:0]           fetch_engine,
    input logic [   DIM_W-1:0]           fetch_cell,
    input logic [ENGINES-1:0][      1:0] entry_valid,
    input logic [ENGINES-1:0][      1:0] entry_slot,
    input logic [ENGINES-1:0][1:0][DIM_W-1:0] entry_cell,
    input logic [ENGINES-1:0]            rd_ptr,
    input logic [ENGINES-1:0]            wr_ptr,
    input logic [ENGINES-1:0][      1:0] entry_beat,
    input logic [ENGINES-1:0]            sub,
    input logic                          fetch_beat,
    input logic                          read_beat
);

  localparam int CNT_W = DIM_W + 1;

  // The invariants below take a record as one beat of one chunk, as at the proof size
  localparam bit ONE_CHUNK = (STREAMS <= ACT_LANES);

  // Cells c < n that engine e takes
  function automatic logic [CNT_W-1:0] own_count(input logic [DIM_W-1:0] n, input int e);
    return (CNT_W'(n) + CNT_W'(ENGINES - 1 - e)) >> ENGINE_W;
  endfunction

  // Records and chunks handed to each engine per queue slot
  logic [ENGINES-1:0][1:0][CNT_W-1:0] records;
  logic [ENGINES-1:0][1:0][CHUNK_W-1:0] chunks;
  logic [ENGINES-1:0][1:0] hit;
  logic [ENGINES-1:0] handoff;
  logic [1:0] live;
  logic [ENGINES-1:0][1:0][CNT_W-1:0] own_total;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      live[s] = slot_valid[s] && !slot_drop[s];
    end
    for (int e = 0; e < ENGINES; e++) begin
      handoff[e] = deal_valid[e] && deal_ready[e];
      for (int s = 0; s < 2; s++) begin
        hit[e][s] = live[s] && (slot_tag[s] == deal_tag[e]);
        own_total[e][s] = own_count(slot_cells[s], e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records <= '0;
      chunks  <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        for (int e = 0; e < ENGINES; e++) begin
          if (handoff[e] && hit[e][s]) begin
            if (32'(chunks[e][s]) == ACT_CHUNKS - 1) begin
              records[e][s] <= records[e][s] + 1'b1;
              chunks[e][s]  <= '0;
            end else begin
              chunks[e][s] <= chunks[e][s] + 1'b1;
            end
          end
          if (slot_new[s]) begin
            records[e][s] <= '0;
            chunks[e][s]  <= '0;
          end
        end
      end
    end
  end

  // Engine e takes cells e, e + ENGINES and so on of the oldest step with records left,
  // chunk after chunk, and a step that is dealt and idle has handed over every record
  logic [ENGINES-1:0] offer_ok;
  logic [ENGINES-1:0] order_ok;
  logic [ENGINES-1:0][1:0] done_ok;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      offer_ok[e] = !deal_valid[e] || (hit[e] != '0);
      order_ok[e] = 1'b1;
      for (int s = 0; s < 2; s++) begin
        if (deal_valid[e] && hit[e][s]) begin
          order_ok[e] = order_ok[e] && (records[e][s] < own_total[e][s])
              && (CNT_W'(deal_cell[e]) == (records[e][s] << ENGINE_W) + CNT_W'(e))
              && (deal_chunk[e] == chunks[e][s])
              && ((head == 1'(s)) || !live[head]
              || (records[e][head] == own_total[e][head]));
        end
        done_ok[e][s] = !(live[s] && slot_dealt[s] && slot_read_idle[s])
            || ((records[e][s] == own_total[e][s]) && (chunks[e][s] == '0));
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      deal_live : assert (&offer_ok);
      deal_order : assert (&order_ok);
      deal_complete : assert (&done_ok);
    end
  end

  // Inductive invariants: each engine's buffer and the read in flight hold the next
  // records of its cells in order, oldest step first
  logic [ENGINES-1:0] buffer_ok;
  logic [1:0] cells_ok;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cells_ok[s] = !live[s] || ((slot_cell[s] <= slot_cells[s])
          && ((slot_cells[s] == '0) ? !slot_dealt[s] : (slot_dealt[s] == (slot_cell[s] == slot_cells[s]))));
    end
    for (int e = 0; e < ENGINES; e++) begin
      logic [2:0] item_valid;
      logic [2:0] item_slot;
      logic [2:0][DIM_W-1:0] item_cell;
      logic [1:0][CNT_W-1:0] next;
      item_valid = {fetch_valid && (fetch_engine == ENGINE_W'(e)), entry_valid[e][!rd_ptr[e]],
          entry_valid[e][rd_ptr[e]]};
      item_slot = {fetch_owner, entry_slot[e][!rd_ptr[e]], entry_slot[e][rd_ptr[e]]};
      item_cell = {fetch_cell, entry_cell[e][!rd_ptr[e]], entry_cell[e][rd_ptr[e]]};
      next = {records[e][1], records[e][0]};
      buffer_ok[e] = ONE_CHUNK && !sub[e] && !(entry_valid[e] & entry_beat[e])
          && (!entry_valid[e][!rd_ptr[e]] || entry_valid[e][rd_ptr[e]])
          && (wr_ptr[e] == (rd_ptr[e] ^ (entry_valid[e] == 2'b01) ^ (entry_valid[e] == 2'b10)));
      for (int i = 0; i < 3; i++) begin
        if (item_valid[i]) begin
          buffer_ok[e] = buffer_ok[e] && slot_valid[item_slot[i]];
          if (live[item_slot[i]]) begin
            buffer_ok[e] = buffer_ok[e]
                && (CNT_W'(item_cell[i]) == (next[item_slot[i]] << ENGINE_W) + CNT_W'(e));
            next[item_slot[i]] = next[item_slot[i]] + 1'b1;
          end
          if ((item_slot[i] != head) && live[head]) begin
            buffer_ok[e] = buffer_ok[e]
                && (own_count(slot_cell[head], e) == own_total[e][head]);
            for (int j = i + 1; j < 3; j++) begin
              buffer_ok[e] = buffer_ok[e] && !(item_valid[j] && (item_slot[j] == head));
            end
          end
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (live[s]) begin
          buffer_ok[e] = buffer_ok[e] && (next[s] == own_count(slot_cell[s], e))
              && (records[e][s] <= own_total[e][s]) && (chunks[e][s] == '0);
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      deal_buffers : assert (&buffer_ok);
      deal_cells : assert ((&cells_ok) && !read_beat && !(fetch_valid && fetch_beat));
    end
  end

  // Reachability
  always @(*) begin
    if (rst_n) begin
      deal_reach_engine1 : cover (handoff[1] && (deal_cell[1] != COL_W'(1)));
      deal_reach_done :
      cover (live[head] && slot_dealt[head] && slot_read_idle[head] && (slot_cells[head] > 2));
      deal_reach_younger : cover (handoff[0] && (deal_tag[0] != slot_tag[head]) && slot_valid[head]);
      deal_reach_stall : cover (deal_valid[0] && !deal_ready[0] && handoff[1]);
      deal_reach_single :
      cover (live[head] && slot_dealt[head] && slot_read_idle[head] && (slot_cells[head] == 1));
      deal_reach_odd :
      cover (live[head] && slot_dealt[head] && slot_read_idle[head] && (slot_cells[head] == 3));
      deal_reach_drop :
      cover (slot_valid[entry_slot[1][rd_ptr[1]]] && slot_drop[entry_slot[1][rd_ptr[1]]]
          && entry_valid[1][rd_ptr[1]]);
    end
  end

endmodule

bind bnp_state_prefetch bnp_state_deal_formal u_deal_formal (
    .clk(clk),
    .rst_n(rst_n),
    .head(head),
    .slot_valid(slot_valid),
    .slot_new(slot_new),
    .slot_drop(slot_drop),
    .slot_tag(slot_tag),
    .slot_cells(slot_cells),
    .slot_dealt(slot_dealt),
    .slot_read_idle(slot_read_idle),
    .deal_valid(deal_valid),
    .deal_ready(deal_ready),
    .deal_tag(deal_tag),
    .deal_cell(deal_cell),
    .deal_chunk(deal_chunk),
    .slot_cell(slot_cell),
    .fetch_valid(fetch_valid),
    .fetch_owner(fetch_owner),
    .fetch_engine(fetch_engine),
    .fetch_cell(fetch_cell),
    .entry_valid({g_engine[1].entry_valid, g_engine[0].entry_valid}),
    .entry_slot({g_engine[1].entry_slot, g_engine[0].entry_slot}),
    .entry_cell({g_engine[1].entry_cell, g_engine[0].entry_cell}),
    .rd_ptr({g_engine[1].rd_ptr, g_engine[0].rd_ptr}),
    .wr_ptr({g_engine[1].wr_ptr, g_engine[0].wr_ptr}),
    .entry_beat({g_engine[1].entry_beat, g_engine[0].entry_beat}),
    .sub({g_engine[1].sub, g_engine[0].sub}),
    .fetch_beat(fetch_beat),
    .read_beat(read_beat)
);
