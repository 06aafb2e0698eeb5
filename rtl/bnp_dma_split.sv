// Request queue and burst splitter of one DMA client. The head request is cut into
// bursts of at most 16 beats that stay inside one 4 KB page, at most one burst per
// cycle. Each burst waits for its turn at the shared firewall, is checked against the
// four windows of its tenant a cycle later and queued with its verdict, so a denied
// burst keeps its place among the client's other bursts.
module bnp_dma_split
  import bnp_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int PAGE_W  = PAGE_4K_SHIFT - BEAT_SHIFT
) (
    input logic clk,
    input logic rst_n,

    // client requests, refused while hold is high
    input  logic     req_valid,
    input  dma_req_t req,
    output logic     req_ready,
    input  logic     hold,
    output logic     idle,

    // shared firewall
    output logic                           check_offer,
    output logic [           TENANT_W-1:0] check_tenant,
    input  logic                           check_grant,
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] check_addr,
    output logic [             PAGE_W-1:0] check_end_low,
    input  logic                           allowed,

    // checked bursts, oldest first
    output logic                           burst_valid,
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] burst_addr,
    output logic [            BURST_W-1:0] burst_beats_m1,
    output logic [           TENANT_W-1:0] burst_tenant,
    output logic [             SLOT_W-1:0] burst_slot,
    output logic                           burst_slot_valid,
    output logic                           burst_last,
    output logic                           burst_denied,
    input  logic                           burst_pop
);

  localparam int OUT_COUNT_W = $clog2(DEPTH) + 1;

  typedef struct packed {
    logic [AXI_ADDR_W-1:BEAT_SHIFT] addr;
    logic [BURST_W-1:0] beats_m1;
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] slot;
    logic slot_valid;
    logic last;
    logic denied;
  } burst_t;

  // request queue
  dma_req_t queued;
  logic     queue_empty;
  logic     queue_full;
  logic     queue_pop;

  bnp_dma_fifo #(
      .WIDTH($bits(dma_req_t)),
      .DEPTH(2)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_valid && req_ready),
      .push_data(req),
      .pop      (queue_pop),
      .head     (queued),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    ()
  );

  assign req_ready = !queue_full && !hold;

  // request being cut
  logic                           cut_valid;
  logic [AXI_ADDR_W-1:BEAT_SHIFT] cut_addr;
  logic [          AXI_LEN_W-1:0] cut_left_m1;
  logic [           TENANT_W-1:0] cut_tenant;
  logic [             SLOT_W-1:0] cut_slot;
  logic                           cut_slot_valid;

  logic [             PAGE_W-1:0] page_left_m1;
  logic [            BURST_W-1:0] size_cap_m1;
  logic [            BURST_W-1:0] size_m1;
  logic                           size_last;
  logic                           emit;
  logic [        OUT_COUNT_W-1:0] out_count;
  logic                           check_valid;

  // burst size: 16 beats, the rest of the page or the rest of the request
  always_comb begin
    page_left_m1 = ~cut_addr[PAGE_4K_SHIFT-1:BEAT_SHIFT];
    size_cap_m1  = BURST_W'(AXI_MAX_BEATS - 1);
    if (page_left_m1 < PAGE_W'(AXI_MAX_BEATS - 1)) begin
      size_cap_m1 = page_left_m1[BURST_W-1:0];
    end
    size_m1   = size_cap_m1;
    size_last = 1'b0;
    if (cut_left_m1 <= AXI_LEN_W'(size_cap_m1)) begin
      size_m1   = cut_left_m1[BURST_W-1:0];
      size_last = 1'b1;
    end
  end

  // The output queue is credited with the burst in the check stage, so a burst
  // that is cut always finds room.
  assign check_offer = cut_valid && (out_count + OUT_COUNT_W'(check_valid) < OUT_COUNT_W'(DEPTH));
  assign check_tenant = cut_tenant;
  assign emit = check_offer && check_grant;
  assign queue_pop = !queue_empty && (!cut_valid || (emit && size_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_valid <= 1'b0;
    end else if (queue_pop) begin
      cut_valid <= 1'b1;
    end else if (emit && size_last) begin
      cut_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      cut_addr       <= queued.addr[AXI_ADDR_W-1:BEAT_SHIFT];
      cut_left_m1    <= queued.beats_m1;
      cut_tenant     <= queued.tenant;
      cut_slot       <= queued.slot;
      cut_slot_valid <= queued.slot_valid;
    end else if (emit) begin
      cut_addr    <= cut_addr + (AXI_ADDR_W - BEAT_SHIFT)'(size_m1) + 1'b1;
      cut_left_m1 <= cut_left_m1 - AXI_LEN_W'(size_m1) - 1'b1;
    end
  end

  // check stage
  burst_t check;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      check.addr       <= cut_addr;
      check.beats_m1   <= size_m1;
      check.tenant     <= cut_tenant;
      check.slot       <= cut_slot;
      check.slot_valid <= cut_slot_valid;
      check.last       <= size_last;
      check.denied     <= 1'b0;
      check_end_low    <= cut_addr[PAGE_4K_SHIFT-1:BEAT_SHIFT] + PAGE_W'(size_m1);
    end
  end

  assign check_addr = check.addr;

  // checked bursts
  burst_t checked;
  burst_t head;
  logic   out_empty;

  always_comb begin
    checked        = check;
    checked.denied = !allowed;
  end

  bnp_dma_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (check_valid),
      .push_data(checked),
      .pop      (burst_pop),
      .head     (head),
      .empty    (out_empty),
      .full     (),
      .count    (out_count)
  );

  assign burst_valid      = !out_empty;
  assign burst_addr       = head.addr;
  assign burst_beats_m1   = head.beats_m1;
  assign burst_tenant     = head.tenant;
  assign burst_slot       = head.slot;
  assign burst_slot_valid = head.slot_valid;
  assign burst_last       = head.last;
  assign burst_denied     = head.denied;

  assign idle             = queue_empty && !cut_valid && !check_valid && out_empty;

endmodule
