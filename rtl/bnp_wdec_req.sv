// Request issuer of the weight decoder, used for the weight and the bias stream.
// It walks the matrices of each queued step in order, sizes bursts with a running
// unit counter and cuts them at 4 KB pages, so every request is one bus burst. It
// reserves buffer room at issue and keeps the step of every request in flight so that
// returning beats can be written or discarded.
module bnp_wdec_req
  import bnp_pkg::*;
#(
    parameter int MAX_BURST = 16,
    parameter int BUF_BEATS = 256,
    parameter int MAX_PENDING = 16,
    parameter int UNITS_FMT0 = 2,
    parameter int UNITS_FMT1 = 3,
    parameter int UNIT_W = 20
) (
    input logic clk,
    input logic rst_n,

    // Queue entries
    input logic [1:0] entry_valid,
    input logic [1:0] entry_stop,
    input logic head,
    input logic push,
    input logic push_index,
    input logic [1:0][TENANT_W-1:0] entry_tenant,
    input logic [1:0][SLOT_W-1:0] entry_slot,
    input logic [1:0] entry_two_matrices,
    input logic [1:0][1:0][ROW_W-1:0] matrix_rows,
    input logic [1:0][1:0][K_W-1:0] matrix_units_per_row,
    input logic [1:0][1:0][AXI_ADDR_W-1:0] matrix_addr,
    input logic [1:0][1:0] matrix_fmt,

    // Beats freed by the reader
    input logic [$clog2(BUF_BEATS+1)-1:0] freed,

    // DMA read client
    output logic req_valid,
    input logic req_ready,
    output dma_req_t req,
    input logic beat_valid,
    input logic beat_last,
    input dma_err_e beat_err,

    // Returning beat
    output logic beat_keep,
    output logic beat_fault,
    output logic beat_index
);

  // The list of requests in flight is a power of two deep, so its pointers wrap freely
  localparam int PEND_W = $clog2(MAX_PENDING);
  localparam int PEND_SLOTS = 1 << PEND_W;
  localparam int USED_W = $clog2(BUF_BEATS + 1);
  localparam int BURST_W = $clog2(MAX_BURST + 1);
  localparam int FULL_FMT0 = MAX_BURST * UNITS_FMT0;
  localparam int FULL_FMT1 = MAX_BURST * UNITS_FMT1;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_4K_SHIFT;
  localparam int PAGE_BEAT_W = PAGE_4K_SHIFT - BEAT_SHIFT;

  typedef enum logic [1:0] {
    IS_IDLE,
    IS_MULT,
    IS_SIZE,
    IS_ISSUE
  } issue_state_e;

  typedef struct packed {
    logic index;
    logic discard;
  } pending_t;

  issue_state_e state;
  logic [1:0] issued;
  logic current;
  logic matrix;
  logic fmt;
  logic [UNIT_W-1:0] units_left;
  logic [PAGE_W-1:0] addr_page;
  logic [PAGE_4K_SHIFT-1:0] addr_offset;
  logic addr_carry;
  logic [PAGE_4K_SHIFT:0] burst_bytes;
  logic [BURST_W-1:0] burst;
  logic burst_last;
  logic [USED_W-1:0] used;

  pending_t pending[PEND_SLOTS];
  logic [PEND_W-1:0] pend_rd;
  logic [PEND_W-1:0] pend_wr;
  logic [PEND_W:0] pend_count;

  logic pick_valid;
  logic pick;
  logic issue;
  logic pop;
  logic [PAGE_BEAT_W-1:0] page_left_m1;
  logic [BURST_W-1:0] size_beats;
  logic size_cut;
  logic size_last;
  logic [UNIT_W-1:0] burst_units;
  logic room;

  // Oldest entry with matrices still to request
  always_comb begin
    pick_valid = 1'b0;
    pick = head;
    if (entry_valid[head] && !issued[head] && !entry_stop[head]) begin
      pick_valid = 1'b1;
    end else if (entry_valid[!head] && !issued[!head] && !entry_stop[!head]) begin
      pick_valid = 1'b1;
      pick = !head;
    end
  end

  // Beat k is in the burst if the matrix still has it and it lies inside the page. The
  // page compare sits beside the unit compare rather than after it, to keep the cut off
  // the end of the size path.
  always_comb begin
    page_left_m1 = ~addr_offset[PAGE_4K_SHIFT-1:BEAT_SHIFT];
    size_beats = '0;
    size_cut = 1'b0;
    for (int k = 0; k < MAX_BURST; k++) begin
      if (UNIT_W'(k * (fmt ? UNITS_FMT1 : UNITS_FMT0)) < units_left) begin
        if (PAGE_BEAT_W'(k) <= page_left_m1) begin
          size_beats = size_beats + 1'b1;
        end else begin
          size_cut = 1'b1;
        end
      end
    end
    size_last = (units_left <= UNIT_W'(fmt ? FULL_FMT1 : FULL_FMT0)) && !size_cut;
  end

  assign burst_bytes = (PAGE_4K_SHIFT + 1)'(burst) << BEAT_SHIFT;
  assign burst_units = fmt ? UNIT_W'(burst) * UNIT_W'(UNITS_FMT1) :
      UNIT_W'(burst) * UNIT_W'(UNITS_FMT0);
  assign room = (32'(used) + 32'(burst) <= BUF_BEATS) && (32'(pend_count) < MAX_PENDING);
  assign issue = (state == IS_ISSUE) && !entry_stop[current] && room && (!req_valid || req_ready);

  // Issue state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IS_IDLE;
      issued <= '0;
      current <= 1'b0;
      matrix <= 1'b0;
      fmt <= 1'b0;
      units_left <= '0;
      addr_page <= '0;
      addr_offset <= '0;
      addr_carry <= 1'b0;
      burst <= '0;
      burst_last <= 1'b0;
    end else begin
      if (push) begin
        issued[push_index] <= 1'b0;
      end

      if (state != IS_IDLE && entry_stop[current]) begin
        state <= IS_IDLE;
      end else begin
        case (state)
          IS_IDLE: begin
            if (pick_valid) begin
              current <= pick;
              matrix  <= 1'b0;
              state   <= IS_MULT;
            end
          end

          IS_MULT: begin
            units_left <= UNIT_W'(matrix_rows[current][matrix] *
                                  matrix_units_per_row[current][matrix]);
            {addr_page, addr_offset} <= matrix_addr[current][matrix];
            addr_carry <= 1'b0;
            fmt <= matrix_fmt[current][matrix];
            state <= IS_SIZE;
          end

          // The page part takes the carry of the previous burst here, one cycle after
          // the offset add, so no stage holds the whole address add.
          IS_SIZE: begin
            addr_page <= addr_page + PAGE_W'(addr_carry);
            addr_carry <= 1'b0;
            burst <= size_beats;
            burst_last <= size_last;
            state <= IS_ISSUE;
          end

          IS_ISSUE: begin
            if (issue) begin
              {addr_carry, addr_offset} <= addr_offset + burst_bytes;
              units_left <= units_left - burst_units;
              if (!burst_last) begin
                state <= IS_SIZE;
              end else if (!matrix && entry_two_matrices[current]) begin
                matrix <= 1'b1;
                state  <= IS_MULT;
              end else begin
                issued[current] <= 1'b1;
                state <= IS_IDLE;
              end
            end
          end

          // Unreachable, because the four named states fill the two bits
          // verilator coverage_off
          default: state <= IS_IDLE;
          // verilator coverage_on
        endcase
      end
    end
  end

  // Request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req <= '0;
    end else if (issue) begin
      req_valid <= 1'b1;
      req.addr <= {addr_page, addr_offset};
      req.beats_m1 <= AXI_LEN_W'(burst - 1'b1);
      req.tenant <= entry_tenant[current];
      req.slot <= entry_slot[current];
      req.slot_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  // Requests in flight
  assign pop = beat_valid && beat_last;
  assign beat_index = pending[pend_rd].index;
  assign beat_keep = beat_valid && !pending[pend_rd].discard && !entry_stop[beat_index] &&
      (beat_err == DE_OK);
  assign beat_fault = beat_valid && !pending[pend_rd].discard && !entry_stop[beat_index] &&
      (beat_err != DE_OK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_rd <= '0;
      pend_wr <= '0;
      pend_count <= '0;
      for (int i = 0; i < PEND_SLOTS; i++) begin
        pending[i] <= '0;
      end
    end else begin
      // A stopped step never takes another beat, even after its entry is reused
      for (int i = 0; i < PEND_SLOTS; i++) begin
        if (entry_stop[pending[i].index]) begin
          pending[i].discard <= 1'b1;
        end
      end
      if (beat_fault) begin
        pending[pend_rd].discard <= 1'b1;
      end
      if (issue) begin
        pending[pend_wr] <= '{index: current, discard: 1'b0};
        pend_wr <= pend_wr + 1'b1;
      end
      if (pop) begin
        pend_rd <= pend_rd + 1'b1;
      end
      pend_count <= pend_count + (PEND_W + 1)'(issue) - (PEND_W + 1)'(pop);
    end
  end

  // Buffer room, reserved at issue and returned by the reader or a discard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      used <= used + (issue ? USED_W'(burst) : '0) - USED_W'(beat_valid && !beat_keep) - freed;
    end
  end

endmodule
