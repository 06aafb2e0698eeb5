// Cell-record prefetch of the state manager. Records of the queued steps are read in
// cell order into a 128-beat ring, with ring room reserved for every beat requested,
// and handed to the cell update one chunk at a time with reset streams zeroed. A build
// of 32 streams or fewer keeps only the first beat of every record.
module bnp_state_prefetch
  import bnp_pkg::*;
#(
    parameter int QUEUE = 2
) (
    input logic clk,
    input logic rst_n,
    bnp_dma_rd_if.client st_rd,
    bnp_cstate_if.source cstate,

    input logic head,
    input logic [QUEUE-1:0] slot_valid,
    input logic [QUEUE-1:0] slot_new,
    input logic [QUEUE-1:0] slot_drop,
    input logic [QUEUE-1:0][TAG_W-1:0] slot_tag,
    input logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant,
    input logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot,
    input logic [QUEUE-1:0][DIM_W-1:0] slot_cells,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_c_addr,
    input logic [QUEUE-1:0][STREAMS-1:0] slot_zero_mask,

    output logic read_err_valid,
    output logic read_err_slot,
    output dma_err_e read_err,
    output logic [QUEUE-1:0] slot_served,
    output logic [QUEUE-1:0] slot_read_idle
);

  // A cell record is two beats of 32 streams each
  localparam int REC_BEATS = CREC_BYTES / BEAT_BYTES;
  localparam int BEAT_STREAMS = (STREAMS < 32) ? STREAMS : 32;
  localparam int BEAT_W = BEAT_STREAMS * CELL_W;
  localparam int USED_BEATS = (STREAMS + 31) / 32;
  localparam int CHUNKS_PER_BEAT = BEAT_STREAMS / ACT_LANES;
  localparam int SUB_W = (CHUNKS_PER_BEAT > 1) ? $clog2(CHUNKS_PER_BEAT) : 1;

  // The ring covers 256 cycles of latency at one cell per ACT_CHUNKS * 4 cycles
  localparam int RING = 128;
  localparam int KEEP_SHIFT = (USED_BEATS == REC_BEATS) ? 0 : 1;
  localparam int RING_W = $clog2(RING);
  localparam int CREDIT_W = RING_W + 1;
  localparam int REQ_BEATS = 16;
  localparam int REQS = 8;
  localparam int REQ_PTR_W = $clog2(REQS);
  localparam int REQ_CNT_W = REQ_PTR_W + 1;
  localparam int LEFT_W = DIM_W + 1;
  localparam int ADDR_LOW_W = 24;

  // Issue side
  logic [QUEUE-1:0] slot_started;
  logic [QUEUE-1:0][REQ_CNT_W-1:0] slot_pending;
  logic fetch_active;
  logic fetch_slot;
  logic [AXI_ADDR_W-1:ADDR_LOW_W] fetch_high;
  logic [ADDR_LOW_W-1:0] fetch_low;
  logic fetch_carry;
  logic [LEFT_W-1:0] fetch_left;
  logic [LEFT_W-1:0] fetch_beats;
  logic fetch_issue;
  logic start_head;
  logic start_next;
  logic [CREDIT_W-1:0] credit;
  logic [CREDIT_W-1:0] credit_back;

  // Outstanding request slots
  logic [REQS-1:0] req_slot_fifo;
  logic [REQ_PTR_W-1:0] req_wr_ptr;
  logic [REQ_PTR_W-1:0] req_rd_ptr;
  logic [REQ_CNT_W-1:0] req_count;
  logic beat_slot;
  logic beat_keep;
  logic beat_odd;
  logic beat_used;
  logic [CREDIT_W-1:0] fetch_room;

  // Landing stage and ring
  logic land_valid;
  logic land_slot;
  logic [BEAT_W-1:0] land_data;
  logic [RING_W-1:0] ring_wr_ptr;
  logic [RING_W-1:0] ring_rd_ptr;
  logic [QUEUE-1:0][CREDIT_W-1:0] slot_buffered;
  logic ram_en;
  logic [RING_W-1:0] ram_addr;
  logic [BEAT_W-1:0] ram_rdata;

  // Hand-off side
  logic serve_slot;
  logic serve_valid;
  logic serve_skip;
  logic serve_read;
  logic [QUEUE-1:0][DIM_W-1:0] slot_cell;
  logic read_beat;
  logic cell_end;
  logic fetch_valid;
  logic fetch_owner;
  logic [DIM_W-1:0] fetch_cell;
  logic fetch_beat;
  logic hold_valid;
  logic hold_slot;
  logic [DIM_W-1:0] hold_cell;
  logic hold_beat;
  logic [SUB_W-1:0] hold_sub;
  logic [BEAT_W-1:0] hold_data;
  logic hold_drop;
  logic hold_free;
  logic handoff;
  logic hold_last;

  // Issue in queue order, one step at a time
  assign start_head = slot_valid[head] && !slot_started[head] && !slot_drop[head] &&
                      (slot_cells[head] != '0);
  assign start_next = slot_valid[~head] && !slot_started[~head] && !slot_drop[~head] &&
                      (slot_cells[~head] != '0) && !start_head;

  assign fetch_beats = (fetch_left > LEFT_W'(REQ_BEATS)) ? LEFT_W'(REQ_BEATS) : fetch_left;
  assign fetch_room = CREDIT_W'(fetch_beats >> KEEP_SHIFT);
  // A carry out of the low address part takes one cycle without a request
  assign st_rd.req_valid = fetch_active && !fetch_carry && (credit >= fetch_room) &&
                           (req_count != REQ_CNT_W'(REQS));
  assign st_rd.req.addr = {fetch_high, fetch_low};
  assign st_rd.req.beats_m1 = AXI_LEN_W'(fetch_beats - 1'b1);
  assign st_rd.req.tenant = slot_tenant[fetch_slot];
  assign st_rd.req.slot = slot_job_slot[fetch_slot];
  assign st_rd.req.slot_valid = 1'b1;
  assign fetch_issue = st_rd.req_valid && st_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_slot   <= 1'b0;
      fetch_high   <= '0;
      fetch_low    <= '0;
      fetch_carry  <= 1'b0;
      fetch_left   <= '0;
      slot_started <= '0;
    end else begin
      if (!fetch_active && (start_head || start_next)) begin
        fetch_active <= 1'b1;
        fetch_slot <= start_head ? head : ~head;
        {fetch_high, fetch_low} <= slot_c_addr[start_head?head : ~head];
        fetch_carry <= 1'b0;
        fetch_left <= LEFT_W'(slot_cells[start_head?head : ~head]) << 1;
        slot_started[start_head?head : ~head] <= 1'b1;
      end else if (fetch_carry) begin
        fetch_high  <= fetch_high + 1'b1;
        fetch_carry <= 1'b0;
      end else if (fetch_issue) begin
        {fetch_carry, fetch_low} <= {1'b0, fetch_low} + ((ADDR_LOW_W + 1)'(fetch_beats) << BEAT_SHIFT);
        fetch_left <= fetch_left - fetch_beats;
        if ((fetch_left == fetch_beats) || slot_drop[fetch_slot]) begin
          fetch_active <= 1'b0;
        end
      end
      for (int s = 0; s < QUEUE; s++) begin
        if (slot_new[s]) begin
          slot_started[s] <= 1'b0;
        end
      end
    end
  end

  // Request order for returning beats
  assign beat_slot = req_slot_fifo[req_rd_ptr];
  assign beat_used = (USED_BEATS == REC_BEATS) || !beat_odd;
  assign beat_keep = st_rd.beat_valid && beat_used && (st_rd.beat_err == DE_OK) &&
                     !slot_drop[beat_slot];
  assign read_err_valid = st_rd.beat_valid && (st_rd.beat_err != DE_OK) && !slot_drop[beat_slot];
  assign read_err_slot = beat_slot;
  assign read_err = st_rd.beat_err;

  always_ff @(posedge clk) begin
    if (fetch_issue) begin
      req_slot_fifo[req_wr_ptr] <= fetch_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wr_ptr <= '0;
      req_rd_ptr <= '0;
      req_count <= '0;
      slot_pending <= '0;
      beat_odd <= 1'b0;
    end else begin
      if (st_rd.beat_valid) begin
        beat_odd <= !beat_odd && !st_rd.beat_last;
      end
      if (fetch_issue) begin
        req_wr_ptr <= req_wr_ptr + 1'b1;
      end
      if (st_rd.beat_valid && st_rd.beat_last) begin
        req_rd_ptr <= req_rd_ptr + 1'b1;
      end
      req_count <= req_count + REQ_CNT_W'(fetch_issue) -
                   REQ_CNT_W'(st_rd.beat_valid && st_rd.beat_last);
      for (int s = 0; s < QUEUE; s++) begin
        slot_pending[s] <= slot_pending[s] + REQ_CNT_W'(fetch_issue && (fetch_slot == 1'(s))) -
            REQ_CNT_W'(st_rd.beat_valid && st_rd.beat_last && (beat_slot == 1'(s)));
      end
    end
  end

  // Landing stage, then one ring write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid <= 1'b0;
    end else begin
      land_valid <= beat_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (st_rd.beat_valid) begin
      land_slot <= beat_slot;
      land_data <= st_rd.beat_data[BEAT_W-1:0];
    end
  end

  // Step whose records are handed over now
  always_comb begin
    serve_slot = head;
    if (!slot_valid[head] || (slot_cells[head] == '0) || slot_served[head] ||
        (slot_drop[head] && slot_read_idle[head])) begin
      serve_slot = ~head;
    end
  end

  assign serve_valid = slot_valid[serve_slot] && (slot_cells[serve_slot] != '0) &&
                       !slot_served[serve_slot];
  assign serve_skip = serve_valid && slot_drop[serve_slot] && (slot_buffered[serve_slot] != '0);

  // A read waits for the whole record and gives way to the landing write
  assign hold_free = !hold_valid || (handoff && hold_last) || hold_drop;
  assign serve_read = serve_valid && !slot_drop[serve_slot] && !land_valid && !fetch_valid &&
                      hold_free && (slot_buffered[serve_slot] >= CREDIT_W'(USED_BEATS));
  assign cell_end = (USED_BEATS == 1) || read_beat;

  assign ram_en = land_valid || serve_read;
  assign ram_addr = land_valid ? ring_wr_ptr : ring_rd_ptr + RING_W'(read_beat);

  bnp_ram_1p #(
      .WIDTH(BEAT_W),
      .DEPTH(RING)
  ) u_ring (
      .clk(clk),
      .en(ram_en),
      .we(land_valid),
      .addr(ram_addr),
      .wdata(land_data),
      .rdata(ram_rdata)
  );

  // Ring pointers, buffered beats and credits
  always_comb begin
    credit_back = '0;
    if (st_rd.beat_valid && beat_used && !beat_keep) begin
      credit_back = credit_back + 1'b1;
    end
    if (serve_skip) begin
      credit_back = credit_back + 1'b1;
    end
    if (serve_read && cell_end) begin
      credit_back = credit_back + CREDIT_W'(USED_BEATS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_ptr <= '0;
      ring_rd_ptr <= '0;
      read_beat <= 1'b0;
      credit <= CREDIT_W'(RING);
      slot_buffered <= '0;
      slot_cell <= '0;
      slot_served <= '0;
    end else begin
      credit <= credit + credit_back - (fetch_issue ? fetch_room : '0);
      if (land_valid) begin
        ring_wr_ptr <= ring_wr_ptr + 1'b1;
      end
      if (serve_skip) begin
        ring_rd_ptr <= ring_rd_ptr + 1'b1;
        read_beat   <= 1'b0;
      end else if (serve_read) begin
        if (cell_end) begin
          ring_rd_ptr <= ring_rd_ptr + RING_W'(USED_BEATS);
          read_beat   <= 1'b0;
        end else begin
          read_beat <= 1'b1;
        end
      end
      for (int s = 0; s < QUEUE; s++) begin
        slot_buffered[s] <= slot_buffered[s] + CREDIT_W'(land_valid && (land_slot == 1'(s))) -
            CREDIT_W'(serve_skip && (serve_slot == 1'(s))) -
            ((serve_read && cell_end && (serve_slot == 1'(s))) ? CREDIT_W'(USED_BEATS) : '0);
        if (serve_read && cell_end && (serve_slot == 1'(s))) begin
          slot_cell[s] <= slot_cell[s] + 1'b1;
        end
        if (handoff && hold_last && (hold_slot == 1'(s)) && (hold_beat == 1'(USED_BEATS - 1)) &&
            (hold_cell == slot_cells[s] - 1'b1)) begin
          slot_served[s] <= 1'b1;
        end
        if (slot_new[s]) begin
          slot_cell[s]   <= '0;
          slot_served[s] <= 1'b0;
        end
      end
    end
  end

  // Read in flight, then the holding register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= serve_read;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_read) begin
      fetch_owner <= serve_slot;
      fetch_cell  <= slot_cell[serve_slot];
      fetch_beat  <= read_beat;
    end
  end

  assign hold_drop = hold_valid && slot_drop[hold_slot];
  assign hold_last = (hold_sub == SUB_W'(CHUNKS_PER_BEAT - 1));
  assign handoff   = cstate.valid && cstate.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_sub   <= '0;
    end else if (fetch_valid) begin
      hold_valid <= 1'b1;
      hold_sub   <= '0;
    end else if (hold_drop || (handoff && hold_last)) begin
      hold_valid <= 1'b0;
    end else if (handoff) begin
      hold_sub <= hold_sub + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      hold_slot <= fetch_owner;
      hold_cell <= fetch_cell;
      hold_beat <= fetch_beat;
      hold_data <= ram_rdata;
    end
  end

  // Chunk out, reset streams zeroed
  assign cstate.valid = hold_valid && !slot_drop[hold_slot];
  assign cstate.tag = slot_tag[hold_slot];
  assign cstate.cell_index = COL_W'(hold_cell);
  assign cstate.chunk = CHUNK_W'(hold_beat * CHUNKS_PER_BEAT + hold_sub);

  for (genvar lane = 0; lane < ACT_LANES; lane++) begin : g_lane
    logic [CELL_W-1:0] raw;
    logic zero;
    assign raw = hold_data[(int'(hold_sub)*ACT_LANES+lane)*CELL_W+:CELL_W];
    assign zero = slot_zero_mask[hold_slot][int'(hold_beat)*BEAT_STREAMS+
                                            int'(hold_sub)*ACT_LANES+lane];
    assign cstate.value[lane] = zero ? '0 : raw;
  end

  // Nothing of a step left inside
  for (genvar s = 0; s < QUEUE; s++) begin : g_idle
    assign slot_read_idle[s] = (slot_pending[s] == '0) && (slot_buffered[s] == '0) &&
                               !(fetch_active && (fetch_slot == 1'(s))) &&
                               !(land_valid && (land_slot == 1'(s))) &&
                               !(fetch_valid && (fetch_owner == 1'(s))) &&
                               !(hold_valid && (hold_slot == 1'(s)));
  end

endmodule
