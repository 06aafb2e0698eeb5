// Write side of the state manager. Columns from the cell update are split into the h
// state, output and cell-record destinations, each a 64-beat ring in which runs of
// contiguous records are merged into requests of up to 16 beats. Sealed requests go
// out on the state-write client with up to 16 in flight, and responses are counted per step.
module bnp_state_writer
  import bnp_pkg::*;
#(
    parameter int QUEUE = 2
) (
    input logic clk,
    input logic rst_n,
    bnp_dma_wr_if.client st_wr,
    bnp_col_if.sink col,

    input logic [QUEUE-1:0] slot_valid,
    input logic [QUEUE-1:0] slot_new,
    input logic [QUEUE-1:0] slot_drop,
    input logic [QUEUE-1:0][TAG_W-1:0] slot_tag,
    input logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant,
    input logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_h_addr,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_out_addr,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_c_addr,
    input logic [QUEUE-1:0][STREAMS-1:0] slot_active_mask,

    output logic write_err_valid,
    output logic write_err_slot,
    output dma_err_e write_err,
    output logic [QUEUE-1:0] slot_last_seen,
    output logic [QUEUE-1:0] slot_write_idle
);

  localparam int DESTS = 3;
  localparam int D_H = 0;
  localparam int D_OUT = 1;
  localparam int D_C = 2;
  localparam int BEAT_STREAMS = (STREAMS < 32) ? STREAMS : 32;
  localparam int H_W = STREAMS * W8_W;
  localparam int C_W = BEAT_STREAMS * CELL_W;
  localparam int RING = 64;
  localparam int RING_W = $clog2(RING);
  localparam int FILL_W = RING_W + 1;
  localparam int MAX_BEATS = AXI_MAX_BEATS;
  localparam int BEATS_W = $clog2(MAX_BEATS) + 1;
  localparam int SEALED = 4;
  localparam int SEALED_W = $clog2(SEALED);
  localparam int DATAQ = 4;
  localparam int DATAQ_W = $clog2(DATAQ);
  localparam int INFLIGHT = AXI_MAX_WRITES;
  localparam int INFLIGHT_W = $clog2(INFLIGHT);
  localparam int PENDING_W = 7;

  typedef struct packed {
    logic owner;
    logic [ROW_W-1:0] start;
    logic [BEATS_W-1:0] beats;
  } sealed_t;

  typedef struct packed {
    logic [1:0] dest;
    logic owner;
    logic skip;
    logic [BEATS_W-1:0] beats;
  } data_job_t;

  // Column stage
  logic in_valid;
  logic in_phase;
  logic in_owner;
  logic in_live;
  logic [ROW_W-1:0] in_col;
  logic [DESTS-1:0] in_dest;
  logic in_last;
  logic [H_W-1:0] in_h;
  logic [STREAMS-1:0][CELL_W-1:0] in_c;
  logic [QUEUE-1:0] col_hit;
  logic in_done;
  logic in_stall;
  logic [DESTS-1:0] want;
  logic [DESTS-1:0] pre_seal;
  logic [DESTS-1:0] post_seal;
  logic [DESTS-1:0] last_seal;
  logic [DESTS-1:0] append;
  logic [DESTS-1:0] ring_write;
  logic [DESTS-1:0] room_ok;

  // Open runs
  logic [DESTS-1:0] open_valid;
  logic [DESTS-1:0] open_owner;
  logic [DESTS-1:0][ROW_W-1:0] open_start;
  logic [DESTS-1:0][ROW_W-1:0] open_next;
  logic [DESTS-1:0][BEATS_W-1:0] open_beats;
  logic [DESTS-1:0][FILL_W-1:0] open_ptr;
  logic [DESTS-1:0] open_discard;
  logic [DESTS-1:0] seal;
  logic [DESTS-1:0] sealed_room;
  logic [DESTS-1:0] run_owner;
  logic [DESTS-1:0][ROW_W-1:0] run_start;
  logic [DESTS-1:0][BEATS_W-1:0] run_beats;

  // Rings
  logic [DESTS-1:0][FILL_W-1:0] ring_tail;
  logic [DESTS-1:0][FILL_W-1:0] ring_head;
  logic [DESTS-1:0][FILL_W-1:0] ring_fill;
  logic [DESTS-1:0] ram_en;
  logic [DESTS-1:0] ram_read;
  logic [DESTS-1:0][RING_W-1:0] ram_addr;
  logic [H_W-1:0] h_rdata;
  logic [H_W-1:0] out_rdata;
  logic [C_W-1:0] c_rdata;
  logic [C_W-1:0] c_wdata;

  // Sealed runs per destination
  sealed_t sealed_fifo[DESTS][SEALED];
  logic [DESTS-1:0][SEALED_W-1:0] sealed_wr_ptr;
  logic [DESTS-1:0][SEALED_W-1:0] sealed_rd_ptr;
  logic [DESTS-1:0][SEALED_W:0] sealed_count;
  logic [DESTS-1:0] sealed_pop;
  logic [DESTS-1:0] sealed_ready;
  logic [1:0] pick;
  logic pick_valid;
  logic [1:0] last_pick;

  // Request register
  logic req_full;
  logic req_skip;
  logic [1:0] req_dest;
  logic req_owner;
  logic [BEATS_W-1:0] req_beats;
  logic req_take;
  logic req_leave;
  logic req_issue;
  sealed_t take_run;
  logic [AXI_ADDR_W-1:0] take_base;
  logic [AXI_ADDR_W-1:0] take_offset;

  // Data jobs in request order
  data_job_t data_fifo[DATAQ];
  logic [DATAQ_W-1:0] data_wr_ptr;
  logic [DATAQ_W-1:0] data_rd_ptr;
  logic [DATAQ_W:0] data_count;
  data_job_t data_head;
  logic [BEATS_W-1:0] data_beat;
  logic data_pop;
  logic data_skip;
  logic data_read;
  logic read_valid;
  logic [1:0] read_dest;
  logic read_owner;
  logic read_odd;
  logic read_last;
  logic [1:0] skid_count;
  logic skid_push;
  logic skid_pop;
  logic [AXI_DATA_W-1:0] skid_data[2];
  logic [AXI_STRB_W-1:0] skid_strb[2];
  logic [1:0] skid_last;
  logic skid_wr_ptr;
  logic skid_rd_ptr;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;

  // Responses
  logic [INFLIGHT-1:0] resp_owner_fifo;
  logic [INFLIGHT_W-1:0] resp_wr_ptr;
  logic [INFLIGHT_W-1:0] resp_rd_ptr;
  logic [INFLIGHT_W:0] inflight;
  logic resp_owner;
  logic [QUEUE-1:0][PENDING_W-1:0] slot_pending;
  logic [QUEUE-1:0][PENDING_W-1:0] sealed_now;

  // Column stage: one column, or two cycles when it carries a cell record
  for (genvar s = 0; s < QUEUE; s++) begin : g_hit
    assign col_hit[s] = slot_valid[s] && (slot_tag[s] == col.tag);
  end

  assign col.ready = !in_valid || in_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_phase <= 1'b0;
    end else if (col.valid && col.ready) begin
      in_valid <= 1'b1;
      in_phase <= 1'b0;
    end else if (in_done) begin
      in_valid <= 1'b0;
    end else if (in_valid && !in_stall && want[D_C]) begin
      in_phase <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (col.valid && col.ready) begin
      in_owner <= col_hit[1];
      in_live <= col_hit != '0;
      in_col <= col.col;
      in_dest <= {col.wr_c, col.wr_out, col.wr_h};
      in_last <= col.last;
      in_h <= col.h;
      in_c <= col.c;
    end
  end

  assign want = (in_valid && in_live && !slot_drop[in_owner]) ? in_dest : '0;

  for (genvar d = 0; d < DESTS; d++) begin : g_dest
    localparam int BEATS_PER_COL = (d == D_C) ? 2 : 1;

    assign open_discard[d] = open_valid[d] && slot_drop[open_owner[d]];
    assign pre_seal[d] = want[d] && !in_phase && open_valid[d] && !open_discard[d] &&
                         ((open_owner[d] != in_owner) || (open_next[d] != in_col));
    assign ring_fill[d] = ring_tail[d] - ring_head[d];
    assign sealed_room[d] = (sealed_count[d] != (SEALED_W + 1)'(SEALED));
    assign room_ok[d] = (ring_fill[d] <= FILL_W'(RING - BEATS_PER_COL)) && sealed_room[d];

    // Record beats go in during phase 0, the second cell-record beat in phase 1
    assign ring_write[d] = want[d] && !in_stall && ((d == D_C) || !in_phase);
    assign append[d] = want[d] && !in_stall && !in_phase;

    // Run as it stands after this cycle's record
    always_comb begin
      run_owner[d] = open_owner[d];
      run_start[d] = open_start[d];
      run_beats[d] = open_beats[d];
      if (append[d] && !open_valid[d]) begin
        run_owner[d] = in_owner;
        run_start[d] = in_col;
        run_beats[d] = BEATS_W'(BEATS_PER_COL);
      end else if (append[d]) begin
        run_beats[d] = open_beats[d] + BEATS_W'(BEATS_PER_COL);
      end
    end

    // Seal when full, at the step's last column, or ahead of a gap
    if (d == D_C) begin : g_c_seal
      assign post_seal[d] = want[d] && !in_stall && in_phase &&
                            ((open_beats[d] == BEATS_W'(MAX_BEATS)) || in_last);
    end else begin : g_col_seal
      assign post_seal[d] = append[d] && ((run_beats[d] == BEATS_W'(MAX_BEATS)) || in_last);
    end
    assign last_seal[d] = in_valid && in_live && !slot_drop[in_owner] && in_last && !in_stall &&
                          !want[d] && !in_phase && open_valid[d] && (open_owner[d] == in_owner);
    assign seal[d] = (pre_seal[d] && sealed_room[d]) || post_seal[d] || last_seal[d];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_valid[d] <= 1'b0;
        open_owner[d] <= 1'b0;
        open_start[d] <= '0;
        open_next[d]  <= '0;
        open_beats[d] <= '0;
        open_ptr[d]   <= '0;
        ring_tail[d]  <= '0;
      end else if (open_discard[d]) begin
        // Unsent records of a dropped step are the newest in the ring
        open_valid[d] <= 1'b0;
        ring_tail[d]  <= open_ptr[d];
      end else begin
        if (ring_write[d]) begin
          ring_tail[d] <= ring_tail[d] + 1'b1;
        end
        if (append[d]) begin
          if (!open_valid[d]) begin
            open_ptr[d] <= ring_tail[d];
          end
          open_valid[d] <= 1'b1;
          open_owner[d] <= run_owner[d];
          open_start[d] <= run_start[d];
          open_beats[d] <= run_beats[d];
          open_next[d]  <= in_col + 1'b1;
        end
        if (seal[d]) begin
          open_valid[d] <= 1'b0;
        end
      end
    end

    // Sealed runs
    always_ff @(posedge clk) begin
      if (seal[d]) begin
        sealed_fifo[d][sealed_wr_ptr[d]] <= '{
            owner: run_owner[d],
            start: run_start[d],
            beats: run_beats[d]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sealed_wr_ptr[d] <= '0;
        sealed_rd_ptr[d] <= '0;
        sealed_count[d]  <= '0;
      end else begin
        if (seal[d]) begin
          sealed_wr_ptr[d] <= sealed_wr_ptr[d] + 1'b1;
        end
        if (sealed_pop[d]) begin
          sealed_rd_ptr[d] <= sealed_rd_ptr[d] + 1'b1;
        end
        sealed_count[d] <= sealed_count[d] + (SEALED_W + 1)'(seal[d]) -
                           (SEALED_W + 1)'(sealed_pop[d]);
      end
    end

    assign sealed_ready[d] = (sealed_count[d] != '0);
    assign ram_read[d] = data_read && (data_head.dest == 2'(d));
    assign ram_en[d] = ring_write[d] || ram_read[d];
    assign ram_addr[d] = ring_write[d] ? ring_tail[d][RING_W-1:0] : ring_head[d][RING_W-1:0];
  end

  // Phase 0 waits for room, for seals ahead of a gap and for dropped runs to clear
  always_comb begin
    in_stall = 1'b0;
    for (int d = 0; d < DESTS; d++) begin
      if (open_discard[d]) begin
        in_stall = 1'b1;
      end
      if (!in_phase && want[d] && !room_ok[d]) begin
        in_stall = 1'b1;
      end
      if (!in_phase && in_last && !sealed_room[d]) begin
        in_stall = 1'b1;
      end
    end
    if (pre_seal != '0) begin
      in_stall = 1'b1;
    end
  end

  assign in_done = in_valid && !in_stall && (!want[D_C] || in_phase);

  // Record beat 1 holds streams 32 to 63, so it stays zero in a build of fewer streams
  if (STREAMS > BEAT_STREAMS) begin : g_c_upper
    assign c_wdata = in_phase ? in_c[STREAMS-1:BEAT_STREAMS] : in_c[BEAT_STREAMS-1:0];
  end else begin : g_c_lower
    assign c_wdata = in_phase ? '0 : in_c;
  end

  bnp_ram_1p #(
      .WIDTH(H_W),
      .DEPTH(RING)
  ) u_h_ring (
      .clk(clk),
      .en(ram_en[D_H]),
      .we(ring_write[D_H]),
      .addr(ram_addr[D_H]),
      .wdata(in_h),
      .rdata(h_rdata)
  );

  bnp_ram_1p #(
      .WIDTH(H_W),
      .DEPTH(RING)
  ) u_out_ring (
      .clk(clk),
      .en(ram_en[D_OUT]),
      .we(ring_write[D_OUT]),
      .addr(ram_addr[D_OUT]),
      .wdata(in_h),
      .rdata(out_rdata)
  );

  bnp_ram_1p #(
      .WIDTH(C_W),
      .DEPTH(RING)
  ) u_c_ring (
      .clk(clk),
      .en(ram_en[D_C]),
      .we(ring_write[D_C]),
      .addr(ram_addr[D_C]),
      .wdata(c_wdata),
      .rdata(c_rdata)
  );

  // Pick a sealed run, round robin
  always_comb begin
    pick = last_pick;
    pick_valid = 1'b0;
    for (int k = 1; k <= DESTS; k++) begin
      int d;
      d = int'(last_pick) + k;
      if (d >= DESTS) begin
        d = d - DESTS;
      end
      if (!pick_valid && sealed_ready[d]) begin
        pick = 2'(d);
        pick_valid = 1'b1;
      end
    end
  end

  assign req_leave = req_full && (req_skip ? (data_count != (DATAQ_W + 1)'(DATAQ)) : req_issue);
  assign req_take  = pick_valid && (!req_full || req_leave);

  for (genvar d = 0; d < DESTS; d++) begin : g_pop
    assign sealed_pop[d] = req_take && (pick == 2'(d));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_full  <= 1'b0;
      last_pick <= 2'(DESTS - 1);
    end else if (req_take) begin
      req_full  <= 1'b1;
      last_pick <= pick;
    end else if (req_leave) begin
      req_full <= 1'b0;
    end
  end

  // Request address from the destination base and the run's first column
  assign take_run = sealed_fifo[pick][sealed_rd_ptr[pick]];

  always_comb begin
    case (pick)
      2'(D_H):   take_base = slot_h_addr[take_run.owner];
      2'(D_OUT): take_base = slot_out_addr[take_run.owner];
      default:   take_base = slot_c_addr[take_run.owner];
    endcase
    take_offset = AXI_ADDR_W'(take_run.start) << ((pick == 2'(D_C)) ? 7 : BEAT_SHIFT);
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      req_skip <= slot_drop[take_run.owner];
      req_dest <= pick;
      req_owner <= take_run.owner;
      req_beats <= take_run.beats;
      st_wr.req.addr <= take_base + take_offset;
      st_wr.req.beats_m1 <= AXI_LEN_W'(take_run.beats - 1'b1);
      st_wr.req.tenant <= slot_tenant[take_run.owner];
      st_wr.req.slot <= slot_job_slot[take_run.owner];
      st_wr.req.slot_valid <= 1'b1;
    end
  end

  assign st_wr.req_valid = req_full && !req_skip && (inflight != (INFLIGHT_W + 1)'(INFLIGHT)) &&
                           (data_count != (DATAQ_W + 1)'(DATAQ));
  assign req_issue = st_wr.req_valid && st_wr.req_ready;

  // Data jobs
  assign data_head = data_fifo[data_rd_ptr];

  always_ff @(posedge clk) begin
    if (req_leave) begin
      data_fifo[data_wr_ptr] <= '{
          dest: req_dest,
          owner: req_owner,
          skip: req_skip,
          beats: req_beats
      };
    end
  end

  assign data_skip = (data_count != '0) && data_head.skip;
  assign data_read = (data_count != '0) && !data_head.skip &&
                     !ring_write[data_head.dest] &&
                     (2'(skid_count) + 2'(read_valid) - 2'(skid_pop) < 2'd2);
  assign data_pop = data_skip || (data_read && (data_beat == data_head.beats - 1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_wr_ptr <= '0;
      data_rd_ptr <= '0;
      data_count  <= '0;
      data_beat   <= '0;
      ring_head   <= '0;
    end else begin
      if (req_leave) begin
        data_wr_ptr <= data_wr_ptr + 1'b1;
      end
      if (data_pop) begin
        data_rd_ptr <= data_rd_ptr + 1'b1;
      end
      data_count <= data_count + (DATAQ_W + 1)'(req_leave) - (DATAQ_W + 1)'(data_pop);
      if (data_pop) begin
        data_beat <= '0;
      end else if (data_read) begin
        data_beat <= data_beat + 1'b1;
      end
      if (data_skip) begin
        ring_head[data_head.dest] <= ring_head[data_head.dest] + FILL_W'(data_head.beats);
      end else if (data_read) begin
        ring_head[data_head.dest] <= ring_head[data_head.dest] + 1'b1;
      end
    end
  end

  // Read in flight, then a two-entry skid towards the client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= data_read;
    end
  end

  always_ff @(posedge clk) begin
    if (data_read) begin
      read_dest  <= data_head.dest;
      read_owner <= data_head.owner;
      read_odd   <= data_beat[0];
      read_last  <= (data_beat == data_head.beats - 1'b1);
    end
  end

  // Beat and strobes: byte s of a column, or bytes 2i and 2i+1 of a cell-record half
  always_comb begin
    beat_data = '0;
    beat_strb = '0;
    case (read_dest)
      2'(D_H):   beat_data[H_W-1:0] = h_rdata;
      2'(D_OUT): beat_data[H_W-1:0] = out_rdata;
      default:   beat_data[C_W-1:0] = c_rdata;
    endcase
    if (read_dest == 2'(D_C)) begin
      for (int i = 0; i < 32; i++) begin
        if ((read_odd ? 32 + i : i) < STREAMS) begin
          beat_strb[2*i]   = slot_active_mask[read_owner][read_odd?32+i : i];
          beat_strb[2*i+1] = slot_active_mask[read_owner][read_odd?32+i : i];
        end
      end
    end else begin
      beat_strb[STREAMS-1:0] = slot_active_mask[read_owner];
    end
  end

  assign skid_push = read_valid;
  assign skid_pop  = st_wr.data_valid && st_wr.data_ready;

  always_ff @(posedge clk) begin
    if (skid_push) begin
      skid_data[skid_wr_ptr] <= beat_data;
      skid_strb[skid_wr_ptr] <= beat_strb;
      skid_last[skid_wr_ptr] <= read_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_count  <= '0;
      skid_wr_ptr <= 1'b0;
      skid_rd_ptr <= 1'b0;
    end else begin
      if (skid_push) begin
        skid_wr_ptr <= ~skid_wr_ptr;
      end
      if (skid_pop) begin
        skid_rd_ptr <= ~skid_rd_ptr;
      end
      skid_count <= skid_count + 2'(skid_push) - 2'(skid_pop);
    end
  end

  assign st_wr.data_valid = (skid_count != '0);
  assign st_wr.data = skid_data[skid_rd_ptr];
  assign st_wr.strb = skid_strb[skid_rd_ptr];
  assign st_wr.data_last = skid_last[skid_rd_ptr];

  // Responses in request order
  assign resp_owner = resp_owner_fifo[resp_rd_ptr];
  assign write_err_valid = st_wr.resp_valid && (st_wr.resp_err != DE_OK) && !slot_drop[resp_owner];
  assign write_err_slot = resp_owner;
  assign write_err = st_wr.resp_err;

  always_ff @(posedge clk) begin
    if (req_issue) begin
      resp_owner_fifo[resp_wr_ptr] <= req_owner;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_wr_ptr <= '0;
      resp_rd_ptr <= '0;
      inflight <= '0;
    end else begin
      if (req_issue) begin
        resp_wr_ptr <= resp_wr_ptr + 1'b1;
      end
      if (st_wr.resp_valid) begin
        resp_rd_ptr <= resp_rd_ptr + 1'b1;
      end
      inflight <= inflight + (INFLIGHT_W + 1)'(req_issue) - (INFLIGHT_W + 1)'(st_wr.resp_valid);
    end
  end

  // Writes per step: sealed runs until their response, or until skipped
  always_comb begin
    sealed_now = '0;
    for (int s = 0; s < QUEUE; s++) begin
      for (int d = 0; d < DESTS; d++) begin
        if (seal[d] && (run_owner[d] == 1'(s))) begin
          sealed_now[s] = sealed_now[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_pending   <= '0;
      slot_last_seen <= '0;
    end else begin
      for (int s = 0; s < QUEUE; s++) begin
        slot_pending[s] <= slot_pending[s] + sealed_now[s] -
            PENDING_W'(data_skip && (data_head.owner == 1'(s))) -
            PENDING_W'(st_wr.resp_valid && (resp_owner == 1'(s)));
        if (in_done && in_live && in_last && (in_owner == 1'(s))) begin
          slot_last_seen[s] <= 1'b1;
        end
        if (slot_new[s]) begin
          slot_last_seen[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < QUEUE; s++) begin : g_idle
    assign slot_write_idle[s] = (slot_pending[s] == '0) &&
                                !(in_valid && in_live && (in_owner == 1'(s))) &&
                                !(open_valid[D_H] && (open_owner[D_H] == 1'(s))) &&
                                !(open_valid[D_OUT] && (open_owner[D_OUT] == 1'(s))) &&
                                !(open_valid[D_C] && (open_owner[D_C] == 1'(s)));
  end

endmodule
