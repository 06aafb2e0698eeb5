// Read side of one DMA client: splitter and firewall, the list of its bursts on the
// bus, and the beat register towards the client. Bus beats of the client's own ID
// arrive in order and pass straight through. A denied burst waits at the head until
// every earlier burst of the client has returned, then plays out its error beats,
// so it needs no data buffer and keeps its place in the beat order. A memory-side
// reset plays out the rest of every burst we hold as bus error beats, oldest first,
// and new requests wait until that is done. A request taken at the first edge of the
// reset is one of those we hold, because req_ready comes from registers only. A burst
// of a tenant in reset is never issued. It waits at the head like a denied burst and
// plays out bus error beats.
module bnp_dma_rdport
  import bnp_pkg::*;
#(
    parameter  int INFLIGHT = 32,
    localparam int BURST_W  = $clog2(AXI_MAX_BEATS),
    localparam int PAGE_W   = PAGE_4K_SHIFT - BEAT_SHIFT
) (
    input logic clk,
    input logic rst_n,
    input logic flush_start,

    bnp_dma_rd_if.dma port,

    input logic [TENANTS-1:0] tenant_flush,

    input logic [AXI_DATA_W-1:0] read_data,

    // shared firewall
    output logic                           check_offer,
    output logic [           TENANT_W-1:0] check_tenant,
    input  logic                           check_grant,
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] check_addr,
    output logic [             PAGE_W-1:0] check_end_low,
    input  logic                           allowed,

    // head burst
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] head_addr,
    output logic [            BURST_W-1:0] head_beats_m1,
    output logic [           TENANT_W-1:0] head_tenant,

    // address channel
    output logic offer,
    input  logic grant,

    // denied bursts
    output logic refuse,
    input  logic refuse_grant,

    // bus beats of this ID
    input  logic r_hit,
    input  logic r_last,
    input  logic r_error,
    output logic r_done,

    // request accounting
    output logic                open_valid,
    output logic [TENANT_W-1:0] open_tenant,
    output logic [  SLOT_W-1:0] open_slot,
    output logic                open_slot_valid,
    output logic                close_valid,
    output logic [TENANT_W-1:0] close_tenant,
    output logic [  SLOT_W-1:0] close_slot,
    output logic                close_slot_valid
);

  typedef struct packed {
    logic [BURST_W-1:0] beats_m1;
    logic last;
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] slot;
    logic slot_valid;
  } issued_t;

  logic head_valid;
  logic head_denied;
  logic head_slot_valid;
  logic head_last;
  logic [SLOT_W-1:0] head_slot;
  logic split_idle;
  logic flushing;
  logic flush_grant;

  bnp_dma_split u_split (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (port.req_valid),
      .req             (port.req),
      .req_ready       (port.req_ready),
      .hold            (flushing),
      .idle            (split_idle),
      .check_offer     (check_offer),
      .check_tenant    (check_tenant),
      .check_grant     (check_grant),
      .check_addr      (check_addr),
      .check_end_low   (check_end_low),
      .allowed         (allowed),
      .burst_valid     (head_valid),
      .burst_addr      (head_addr),
      .burst_beats_m1  (head_beats_m1),
      .burst_tenant    (head_tenant),
      .burst_slot      (head_slot),
      .burst_slot_valid(head_slot_valid),
      .burst_last      (head_last),
      .burst_denied    (head_denied),
      .burst_pop       (grant || refuse_grant || flush_grant)
  );

  assign open_valid      = port.req_valid && port.req_ready;
  assign open_tenant     = port.req.tenant;
  assign open_slot       = port.req.slot;
  assign open_slot_valid = port.req.slot_valid;

  // bursts on the bus, oldest first
  issued_t issued_head;
  logic    issued_empty;
  logic    issued_full;
  logic    deliver;
  logic    drop;
  logic    drop_last;
  logic [BURST_W-1:0] head_beat;

  bnp_dma_fifo #(
      .WIDTH($bits(issued_t)),
      .DEPTH(INFLIGHT)
  ) u_issued (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant),
      .push_data({head_beats_m1, head_last, head_tenant, head_slot, head_slot_valid}),
      .pop      ((deliver && r_last) || (drop && drop_last)),
      .head     (issued_head),
      .empty    (issued_empty),
      .full     (issued_full),
      .count    ()
  );

  assign deliver = r_hit && !issued_empty;
  assign r_done  = deliver && r_last;

  // beats of the head burst delivered so far
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_beat <= '0;
    end else if ((deliver && r_last) || (drop && drop_last)) begin
      head_beat <= '0;
    end else if (deliver || drop) begin
      head_beat <= head_beat + 1'b1;
    end
  end

  // error beats of a denied burst, or of one dropped at a reset
  logic                    refuse_active;
  dma_err_e                refuse_err;
  logic     [ BURST_W-1:0] refuse_left;
  logic                    refuse_req_last;
  logic     [TENANT_W-1:0] refuse_tenant;
  logic     [  SLOT_W-1:0] refuse_slot;
  logic                    refuse_slot_valid;

  logic                    head_flushed;

  assign head_flushed = tenant_flush[head_tenant];
  assign offer = head_valid && !head_denied && !refuse_active && !issued_full && !flushing &&
      !head_flushed;
  // A denied burst at the first edge of a memory-side reset waits to be flushed, so it
  // gets bus errors as every other request of the reset does
  assign refuse = head_valid && head_denied && !refuse_active && issued_empty && !flushing &&
      !flush_start && !head_flushed;
  assign flush_grant = head_valid && !refuse_active && issued_empty && (flushing || head_flushed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_active <= 1'b0;
    end else if (refuse_grant || flush_grant) begin
      refuse_active <= 1'b1;
    end else if (refuse_left == '0) begin
      refuse_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_grant || flush_grant) begin
      refuse_err        <= flush_grant ? DE_BUS : DE_WINDOW;
      refuse_left       <= head_beats_m1;
      refuse_req_last   <= head_last;
      refuse_tenant     <= head_tenant;
      refuse_slot       <= head_slot;
      refuse_slot_valid <= head_slot_valid;
    end else if (refuse_active) begin
      refuse_left <= refuse_left - 1'b1;
    end
  end

  // memory-side reset
  logic port_empty;

  assign port_empty = split_idle && issued_empty && !refuse_active;
  assign drop = flushing && !issued_empty;
  assign drop_last = (head_beat == issued_head.beats_m1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else if (flush_start) begin
      flushing <= !port_empty || open_valid;
    end else if (port_empty) begin
      flushing <= 1'b0;
    end
  end

  // beat register
  logic                    beat_valid;
  logic                    beat_last;
  dma_err_e                beat_err;
  logic                    beat_zero;
  logic     [TENANT_W-1:0] beat_tenant;
  logic     [  SLOT_W-1:0] beat_slot;
  logic                    beat_slot_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= deliver || drop || refuse_active;
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      beat_last       <= r_last && issued_head.last;
      beat_err        <= r_error ? DE_BUS : DE_OK;
      beat_zero       <= 1'b0;
      beat_tenant     <= issued_head.tenant;
      beat_slot       <= issued_head.slot;
      beat_slot_valid <= issued_head.slot_valid;
    end else if (drop) begin
      beat_last       <= drop_last && issued_head.last;
      beat_err        <= DE_BUS;
      beat_zero       <= 1'b1;
      beat_tenant     <= issued_head.tenant;
      beat_slot       <= issued_head.slot;
      beat_slot_valid <= issued_head.slot_valid;
    end else if (refuse_active) begin
      beat_last       <= (refuse_left == '0) && refuse_req_last;
      beat_err        <= refuse_err;
      beat_zero       <= 1'b1;
      beat_tenant     <= refuse_tenant;
      beat_slot       <= refuse_slot;
      beat_slot_valid <= refuse_slot_valid;
    end
  end

  // Error beats carry zeros, never the shared read data of another client.
  assign port.beat_valid  = beat_valid;
  assign port.beat_data   = beat_zero ? '0 : read_data;
  assign port.beat_last   = beat_last;
  assign port.beat_err    = beat_err;

  assign close_valid      = beat_valid && beat_last;
  assign close_tenant     = beat_tenant;
  assign close_slot       = beat_slot;
  assign close_slot_valid = beat_slot_valid;

endmodule
