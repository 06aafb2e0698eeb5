// Cell-record prefetch of the state manager. Records of the queued steps are read in
// cell order into a 128-beat ring of two banks, with ring room reserved for every beat
// requested. Record c goes to the buffer of engine c mod ENGINES and is handed to that
// engine's cell update one chunk at a time with reset streams zeroed. A build of 32
// streams or fewer keeps only the first beat of every record.
module bnp_state_prefetch
  import bnp_pkg::*;
#(
    parameter int QUEUE = 2
) (
    input logic clk,
    input logic rst_n,
    bnp_dma_rd_if.client st_rd,
    bnp_cstate_if.source cstate[ENGINES],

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
    output logic [QUEUE-1:0] slot_dealt,
    output logic [QUEUE-1:0] slot_read_idle
);

  // A cell record is two beats of 32 streams each
  localparam int REC_BEATS = CREC_BYTES / BEAT_BYTES;
  localparam int BEAT_STREAMS = (STREAMS < 32) ? STREAMS : 32;
  localparam int BEAT_W = BEAT_STREAMS * CELL_W;
  localparam int USED_BEATS = (STREAMS + 31) / 32;
  localparam int CHUNKS_PER_BEAT = BEAT_STREAMS / ACT_LANES;
  localparam int SUB_W = (CHUNKS_PER_BEAT > 1) ? $clog2(CHUNKS_PER_BEAT) : 1;

  // Both engines on four-group LSTM rows take a record of two beats every 8 cycles, and
  // on four-group GRU rows every 6 cycles. At a round trip of about 290 cycles that is
  // 73 or 97 beats in flight, 5 or 7 requests, so 8 requests and a 128-beat ring keep
  // ahead of both with a request to spare.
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

  // Beats of each engine's record buffer, one whole record at full size
  localparam int BUFFER = 2;
  localparam int BUFFER_W = $clog2(BUFFER);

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
  logic [RING_W-1:0] read_addr;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][RING_W-2:0] bank_addr;
  logic [1:0][BEAT_W-1:0] bank_rdata;
  logic [BEAT_W-1:0] ram_rdata;

  // Hand-off side
  logic serve_slot;
  logic serve_valid;
  logic serve_skip;
  logic serve_read;
  logic [ENGINE_W-1:0] deal_engine;
  logic [QUEUE-1:0][DIM_W-1:0] slot_cell;
  logic read_beat;
  logic cell_end;
  logic fetch_valid;
  logic fetch_owner;
  logic [ENGINE_W-1:0] fetch_engine;
  logic [DIM_W-1:0] fetch_cell;
  logic fetch_beat;
  logic fetch_bank;
  logic [ENGINES-1:0] buffer_room;
  logic [QUEUE-1:0][ENGINES-1:0] buffer_holds;

  // Hand-off of every engine, flattened for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENGINES-1:0] deal_valid;
  logic [ENGINES-1:0] deal_ready;
  logic [ENGINES-1:0][TAG_W-1:0] deal_tag;
  logic [ENGINES-1:0][COL_W-1:0] deal_cell;
  logic [ENGINES-1:0][CHUNK_W-1:0] deal_chunk;
  logic [ENGINES-1:0] deal_drop;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Step whose records are read out of the ring now
  always_comb begin
    serve_slot = head;
    if (!slot_valid[head] || (slot_cells[head] == '0) || slot_dealt[head] ||
        (slot_drop[head] && slot_read_idle[head])) begin
      serve_slot = ~head;
    end
  end

  assign serve_valid = slot_valid[serve_slot] && (slot_cells[serve_slot] != '0) &&
                       !slot_dealt[serve_slot];
  assign serve_skip = serve_valid && slot_drop[serve_slot] && (slot_buffered[serve_slot] != '0);
  assign deal_engine = ENGINE_W'(slot_cell[serve_slot]);

  // A read waits for the whole record and for room in its engine's buffer. The ring is
  // two banks by beat parity, so a read goes on beside a landing write to the other bank
  // and a landing burst holds the reads back by a cycle at most.
  assign read_addr = ring_rd_ptr + RING_W'(read_beat);
  assign serve_read = serve_valid && !slot_drop[serve_slot] &&
                      !(land_valid && (ring_wr_ptr[0] == read_addr[0])) &&
                      buffer_room[deal_engine] &&
                      (slot_buffered[serve_slot] >= CREDIT_W'(USED_BEATS));
  assign cell_end = (USED_BEATS == 1) || read_beat;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b]   = land_valid && (ring_wr_ptr[0] == 1'(b));
    assign bank_en[b]   = bank_we[b] || (serve_read && (read_addr[0] == 1'(b)));
    assign bank_addr[b] = bank_we[b] ? ring_wr_ptr[RING_W-1:1] : read_addr[RING_W-1:1];

    bnp_ram_1p #(
        .WIDTH(BEAT_W),
        .DEPTH(RING / 2)
    ) u_ring (
        .clk(clk),
        .en(bank_en[b]),
        .we(bank_we[b]),
        .addr(bank_addr[b]),
        .wdata(land_data),
        .rdata(bank_rdata[b])
    );
  end

  assign ram_rdata = bank_rdata[fetch_bank];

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
      slot_dealt <= '0;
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
          if (slot_cell[s] == slot_cells[s] - 1'b1) begin
            slot_dealt[s] <= 1'b1;
          end
        end
        if (slot_new[s]) begin
          slot_cell[s]  <= '0;
          slot_dealt[s] <= 1'b0;
        end
      end
    end
  end

  // Read in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= serve_read;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_read) begin
      fetch_owner  <= serve_slot;
      fetch_engine <= deal_engine;
      fetch_cell   <= slot_cell[serve_slot];
      fetch_beat   <= read_beat;
      fetch_bank   <= read_addr[0];
    end
  end

  // Record buffer of each engine, chunks out with reset streams zeroed. Records reach
  // the buffers in cell order, so the record of the oldest unit not yet through the
  // column merge is always in its buffer or next out of the ring.
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic [BUFFER-1:0] entry_valid;
    logic [BUFFER-1:0] entry_slot;
    logic [BUFFER-1:0][DIM_W-1:0] entry_cell;
    logic [BUFFER-1:0] entry_beat;
    logic [BUFFER-1:0][BEAT_W-1:0] entry_data;
    logic [BUFFER_W-1:0] wr_ptr;
    logic [BUFFER_W-1:0] rd_ptr;
    logic [SUB_W-1:0] sub;
    logic [BUFFER_W:0] used;
    logic push;
    logic pop;
    logic front_valid;
    logic front_slot;
    logic front_beat;
    logic front_drop;
    logic front_last;
    logic handoff;
    logic [BEAT_W-1:0] front_data;

    assign push = fetch_valid && (fetch_engine == ENGINE_W'(e));
    assign front_valid = entry_valid[rd_ptr];
    assign front_slot = entry_slot[rd_ptr];
    assign front_beat = entry_beat[rd_ptr];
    assign front_data = entry_data[rd_ptr];
    assign front_drop = front_valid && slot_drop[front_slot];
    assign front_last = (sub == SUB_W'(CHUNKS_PER_BEAT - 1));
    assign handoff = cstate[e].valid && cstate[e].ready;
    assign pop = front_drop || (handoff && front_last);

    always_comb begin
      used = '0;
      for (int i = 0; i < BUFFER; i++) begin
        used = used + (BUFFER_W + 1)'(entry_valid[i]);
      end
    end

    // Room counts the read in flight
    assign buffer_room[e] = (used + (BUFFER_W + 1)'(push)) < (BUFFER_W + 1)'(BUFFER);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid <= '0;
        wr_ptr <= '0;
        rd_ptr <= '0;
        sub <= '0;
      end else begin
        if (push) begin
          entry_valid[wr_ptr] <= 1'b1;
          wr_ptr <= wr_ptr + 1'b1;
        end
        if (pop) begin
          entry_valid[rd_ptr] <= 1'b0;
          rd_ptr <= rd_ptr + 1'b1;
          sub <= '0;
        end else if (handoff) begin
          sub <= sub + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        entry_slot[wr_ptr] <= fetch_owner;
        entry_cell[wr_ptr] <= fetch_cell;
        entry_beat[wr_ptr] <= fetch_beat;
        entry_data[wr_ptr] <= ram_rdata;
      end
    end

    assign cstate[e].valid = front_valid && !slot_drop[front_slot];
    assign cstate[e].tag = slot_tag[front_slot];
    assign cstate[e].cell_index = COL_W'(entry_cell[rd_ptr]);
    assign cstate[e].chunk = CHUNK_W'(front_beat * CHUNKS_PER_BEAT + sub);

    for (genvar lane = 0; lane < ACT_LANES; lane++) begin : g_lane
      logic [CELL_W-1:0] raw;
      logic zero;
      assign raw = front_data[(int'(sub)*ACT_LANES+lane)*CELL_W+:CELL_W];
      assign zero = slot_zero_mask[front_slot][int'(front_beat)*BEAT_STREAMS+
                                               int'(sub)*ACT_LANES+lane];
      assign cstate[e].value[lane] = zero ? '0 : raw;
    end

    for (genvar s = 0; s < QUEUE; s++) begin : g_holds
      logic [BUFFER-1:0] hit;
      for (genvar i = 0; i < BUFFER; i++) begin : g_entry
        assign hit[i] = entry_valid[i] && (entry_slot[i] == 1'(s));
      end
      assign buffer_holds[s][e] = (hit != '0);
    end

    // Hand-off, flattened
    assign deal_valid[e] = cstate[e].valid;
    assign deal_ready[e] = cstate[e].ready;
    assign deal_tag[e]   = cstate[e].tag;
    assign deal_cell[e]  = cstate[e].cell_index;
    assign deal_chunk[e] = cstate[e].chunk;
    assign deal_drop[e]  = front_drop;
  end

  // Nothing of a step left inside
  for (genvar s = 0; s < QUEUE; s++) begin : g_idle
    assign slot_read_idle[s] = (slot_pending[s] == '0) && (slot_buffered[s] == '0) &&
                               !(fetch_active && (fetch_slot == 1'(s))) &&
                               !(land_valid && (land_slot == 1'(s))) &&
                               !(fetch_valid && (fetch_owner == 1'(s))) &&
                               (buffer_holds[s] == '0);
  end

endmodule
