// Write side of one DMA client: splitter and firewall, the write buffer, and the
// response queue. Client beats pass a two-beat intake queue and fill the buffer burst
// by burst, and a burst is offered to the address channel only once all its beats are
// in. The buffer's two banks take turns, one cycle written and the next read, so
// filling and draining never arbitrate with each other. Beats of a denied burst are
// accepted and dropped. Every burst, sent or denied, enters the response queue in
// order, and each request gets one response carrying the worst error of its bursts.
// A memory-side reset turns every burst we hold into a bus error: its data is taken
// and dropped, and it retires without waiting for a response. A request taken at the
// first edge of the reset counts among those, because req_ready comes from registers
// only. A burst of a tenant in reset is dropped the same way at the head, and its
// buffered beats are skipped.
module bnp_dma_wrport
  import bnp_pkg::*;
#(
    parameter int BUFFER_ROWS = 64,
    localparam int BURST_W = $clog2(AXI_MAX_BEATS),
    localparam int PAGE_W = PAGE_4K_SHIFT - BEAT_SHIFT
) (
    input logic clk,
    input logic rst_n,
    input logic flush_start,

    bnp_dma_wr_if.dma port,

    input logic [TENANTS-1:0] tenant_flush,

    // shared firewall
    output logic                           check_offer,
    output logic [           TENANT_W-1:0] check_tenant,
    input  logic                           check_grant,
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] check_addr,
    output logic [             PAGE_W-1:0] check_end_low,
    input  logic                           allowed,

    // head burst with all its data buffered
    output logic [AXI_ADDR_W-1:BEAT_SHIFT] head_addr,
    output logic [            BURST_W-1:0] head_beats_m1,
    output logic [           TENANT_W-1:0] head_tenant,

    // address channel
    output logic offer,
    input  logic grant,

    // denied bursts
    output logic refuse,
    input  logic refuse_grant,

    // buffer reads for the write data channel, data one cycle later
    output logic                  drain_bank,
    output logic                  drain_turn,
    input  logic                  read_en,
    output logic [AXI_DATA_W-1:0] read_data,
    output logic [AXI_STRB_W-1:0] read_strb,

    // responses of this ID
    input logic b_hit,
    input logic b_error,

    // request accounting
    output logic                close_valid,
    output logic [TENANT_W-1:0] close_tenant,
    output logic [  SLOT_W-1:0] close_slot,
    output logic                close_slot_valid
);

  localparam int BUFFER_BEATS = 2 * BUFFER_ROWS;
  localparam int BEAT_PTR_W = $clog2(BUFFER_BEATS);
  localparam int ENTRY_W = AXI_STRB_W + AXI_DATA_W;

  typedef struct packed {
    logic [AXI_ADDR_W-1:BEAT_SHIFT] addr;
    logic [BURST_W-1:0] beats_m1;
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] slot;
    logic slot_valid;
    logic last;
    logic denied;
  } burst_t;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } entry_t;

  typedef struct packed {
    logic denied;
    logic dropped;
    logic last;
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] slot;
    logic slot_valid;
  } sent_t;

  // bursts waiting for data
  burst_t filling;
  logic   filling_valid;
  logic   filling_pop;
  logic   split_idle;
  logic   flushing;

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
      .burst_valid     (filling_valid),
      .burst_addr      (filling.addr),
      .burst_beats_m1  (filling.beats_m1),
      .burst_tenant    (filling.tenant),
      .burst_slot      (filling.slot),
      .burst_slot_valid(filling.slot_valid),
      .burst_last      (filling.last),
      .burst_denied    (filling.denied),
      .burst_pop       (filling_pop)
  );

  // The intake queue is not cleared at a memory-side reset, because its beats belong
  // to bursts that the flush still has to take and drop.
  entry_t intake_head;
  logic   intake_empty;
  logic   intake_full;
  logic   take;
  logic   fill;

  bnp_dma_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(2)
  ) u_intake (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (take && !(intake_empty && fill)),
      .push_data({port.strb, port.data}),
      .pop      (fill && !intake_empty),
      .head     (intake_head),
      .empty    (intake_empty),
      .full     (intake_full),
      .count    ()
  );

  assign port.data_ready = !intake_full;
  assign take = port.data_valid && port.data_ready;

  // buffer fill, a beat passing the empty intake queue straight to its bank
  logic   [BEAT_PTR_W-1:0] fill_ptr;
  logic   [BEAT_PTR_W-1:0] drain_ptr;
  logic   [  BEAT_PTR_W:0] used;
  logic   [   BURST_W-1:0] fill_beat;
  logic                    ready_full;
  logic                    fill_valid;
  entry_t                  fill_entry;
  logic                    store;
  logic                    discard;
  logic                    skip;
  logic   [  BEAT_PTR_W:0] skip_beats;

  assign fill_valid = !intake_empty || port.data_valid;
  assign fill_entry = intake_empty ? {port.strb, port.data} : intake_head;
  assign discard = filling.denied || flushing;
  assign fill = fill_valid && filling_valid && !ready_full &&
      (discard || (used < (BEAT_PTR_W + 1)'(BUFFER_BEATS) && fill_ptr[0] != drain_turn));
  assign store = fill && !discard;
  assign filling_pop = fill && (fill_beat == filling.beats_m1);

  // bank turns, the drain side reading bank drain_turn and the fill side the other
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_turn <= 1'b0;
    end else begin
      drain_turn <= !drain_turn;
    end
  end

  assign drain_bank = drain_ptr[0];

  // The buffer empties at a memory-side reset, because every burst in it is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || flush_start) begin
      fill_ptr  <= '0;
      drain_ptr <= '0;
      used      <= '0;
    end else begin
      if (store) begin
        fill_ptr <= fill_ptr + 1'b1;
      end
      if (read_en) begin
        drain_ptr <= drain_ptr + 1'b1;
      end else if (skip) begin
        drain_ptr <= drain_ptr + BEAT_PTR_W'(skip_beats);
      end
      used <= used + (BEAT_PTR_W + 1)'(store) - (BEAT_PTR_W + 1)'(read_en) -
          (skip ? skip_beats : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_beat <= '0;
    end else if (filling_pop) begin
      fill_beat <= '0;
    end else if (fill) begin
      fill_beat <= fill_beat + 1'b1;
    end
  end

  // write buffer, two banks by beat parity
  logic [1:0][ENTRY_W-1:0] bank_rdata;
  logic                    read_bank;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_here;
    logic read_here;

    assign write_here = store && (fill_ptr[0] == 1'(bank));
    assign read_here  = read_en && (drain_ptr[0] == 1'(bank));

    bnp_ram_1p #(
        .WIDTH(ENTRY_W),
        .DEPTH(BUFFER_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (write_here ? fill_ptr[BEAT_PTR_W-1:1] : drain_ptr[BEAT_PTR_W-1:1]),
        .wdata(fill_entry),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_bank <= drain_ptr[0];
    end
  end

  assign {read_strb, read_data} = bank_rdata[read_bank];

  // bursts with all data in
  logic   head_valid;
  burst_t ready_head;
  logic   ready_empty;
  logic   sent_full;
  logic   drop;

  bnp_dma_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(8)
  ) u_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (filling_pop),
      .push_data(filling),
      .pop      (grant || refuse_grant || drop),
      .head     (ready_head),
      .empty    (ready_empty),
      .full     (ready_full),
      .count    ()
  );

  assign head_valid    = !ready_empty;
  assign head_addr     = ready_head.addr;
  assign head_beats_m1 = ready_head.beats_m1;
  assign head_tenant   = ready_head.tenant;

  // Beats granted to the bus and not yet read out. A dropped burst skips its beats
  // only when none are owed, because the feed reads the buffer in order.
  logic [BEAT_PTR_W:0] owed;
  logic                head_flushed;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_start) begin
      owed <= '0;
    end else begin
      owed <= owed + (grant ? (BEAT_PTR_W + 1)'(head_beats_m1) + 1'b1 : '0) -
          (BEAT_PTR_W + 1)'(read_en);
    end
  end

  // The parent holds back offer and refuse while the head's tenant is cut off, and
  // refuse at the start of a memory-side reset. Doing it there keeps both outputs
  // free of inputs, which the block's port budgets need.
  assign head_flushed = tenant_flush[ready_head.tenant];
  assign offer = head_valid && !ready_head.denied && !sent_full && !flushing;
  assign refuse = head_valid && ready_head.denied && !sent_full && !flushing;
  assign drop = head_valid && !sent_full &&
      (flushing || (head_flushed && (ready_head.denied || owed == '0)));
  assign skip = drop && !flushing && !ready_head.denied;
  assign skip_beats = (BEAT_PTR_W + 1)'(head_beats_m1) + 1'b1;

  // bursts awaiting their response, oldest first
  sent_t sent_head;
  logic  sent_empty;
  logic  reply_error;
  logic  reply_empty;
  logic  retire;

  bnp_dma_fifo #(
      .WIDTH($bits(sent_t)),
      .DEPTH(32)
  ) u_sent (
      .clk(clk),
      .rst_n(rst_n),
      .push(grant || refuse_grant || drop),
      .push_data({
        refuse_grant,
        drop,
        ready_head.last,
        ready_head.tenant,
        ready_head.slot,
        ready_head.slot_valid
      }),
      .pop(retire),
      .head(sent_head),
      .empty(sent_empty),
      .full(sent_full),
      .count()
  );

  // Responses are queued because a denied burst ahead of them retires first. Those
  // that came before a memory-side reset still answer the oldest bursts sent.
  bnp_dma_fifo #(
      .WIDTH(1),
      .DEPTH(AXI_MAX_WRITES)
  ) u_replies (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (b_hit),
      .push_data(b_error),
      .pop      (retire && !sent_head.denied && !sent_head.dropped && !reply_empty),
      .head     (reply_error),
      .empty    (reply_empty),
      .full     (),
      .count    ()
  );

  // one response per request
  dma_err_e                burst_err;
  dma_err_e                worst_err;
  dma_err_e                request_err;
  logic                    resp_valid;
  dma_err_e                resp_err;
  logic     [TENANT_W-1:0] resp_tenant;
  logic     [  SLOT_W-1:0] resp_slot;
  logic                    resp_slot_valid;

  assign retire = !sent_empty &&
      (sent_head.denied || sent_head.dropped || !reply_empty || flushing);

  always_comb begin
    burst_err = DE_OK;
    if (sent_head.denied) begin
      burst_err = DE_WINDOW;
    end else if (sent_head.dropped || reply_empty || reply_error) begin
      burst_err = DE_BUS;
    end
    worst_err = (burst_err > request_err) ? burst_err : request_err;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_err <= DE_OK;
      resp_valid  <= 1'b0;
    end else begin
      resp_valid <= retire && sent_head.last;
      if (retire) begin
        request_err <= sent_head.last ? DE_OK : worst_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire && sent_head.last) begin
      resp_err        <= worst_err;
      resp_tenant     <= sent_head.tenant;
      resp_slot       <= sent_head.slot;
      resp_slot_valid <= sent_head.slot_valid;
    end
  end

  // memory-side reset
  logic port_empty;

  assign port_empty = split_idle && ready_empty && sent_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else if (flush_start) begin
      flushing <= !port_empty || (port.req_valid && port.req_ready);
    end else if (port_empty) begin
      flushing <= 1'b0;
    end
  end

  assign port.resp_valid  = resp_valid;
  assign port.resp_err    = resp_err;

  assign close_valid      = resp_valid;
  assign close_tenant     = resp_tenant;
  assign close_slot       = resp_slot;
  assign close_slot_valid = resp_slot_valid;

endmodule
