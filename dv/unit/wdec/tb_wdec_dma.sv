// DMA read client model: random request ready, in-order beats after a random latency
module tb_wdec_dma
  import bnp_pkg::*;
#(
    parameter int MIN_LATENCY = 4,
    parameter int MAX_LATENCY = 60
) (
    input logic clk,
    input logic rst_n,
    bnp_dma_rd_if.dma port
);

  typedef struct {
    longint unsigned addr;
    int beats;
    longint due;
    dma_err_e err;
  } pending_t;

  logic [AXI_DATA_W-1:0] mem[longint unsigned];
  dma_err_e bad[longint unsigned];
  pending_t pending[$];
  longint cycle;
  int beat;
  int ready_pct;
  int gap_pct;
  int min_latency;
  int max_latency;
  longint last_due;

  function automatic void write_beat(input longint unsigned addr,
                                     input logic [AXI_DATA_W-1:0] data);
    mem[addr>>BEAT_SHIFT] = data;
  endfunction

  function automatic void set_bad(input longint unsigned addr, input dma_err_e err);
    bad[addr>>BEAT_SHIFT] = err;
  endfunction

  function automatic int outstanding();
    return pending.size();
  endfunction

  initial begin
    ready_pct = 70;
    gap_pct = 20;
    min_latency = MIN_LATENCY;
    max_latency = MAX_LATENCY;
    cycle = 0;
    beat = 0;
    last_due = 0;
    port.req_ready = 1'b0;
    port.beat_valid = 1'b0;
    port.beat_data = '0;
    port.beat_last = 1'b0;
    port.beat_err = DE_OK;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      beat <= 0;
      last_due <= 0;
      port.req_ready <= 1'b0;
      port.beat_valid <= 1'b0;
      port.beat_last <= 1'b0;
    end else begin
      // Accept a request
      if (port.req_valid && port.req_ready) begin
        pending_t p;
        p.addr  = longint'(port.req.addr);
        p.beats = int'(port.req.beats_m1) + 1;
        p.due   = cycle + min_latency + longint'($urandom_range(0, max_latency - min_latency));
        if (p.due < last_due) p.due = last_due;
        last_due <= p.due;
        p.err = DE_OK;
        for (int b = 0; b < p.beats; b++) begin
          longint unsigned a;
          a = (p.addr >> BEAT_SHIFT) + longint'(b);
          if (bad.exists(a)) p.err = bad[a];
        end
        pending.push_back(p);
      end
      port.req_ready <= ($urandom_range(0, 99) < ready_pct);

      // Return beats in order
      if (pending.size() != 0 && pending[0].due <= cycle && ($urandom_range(
              0, 99
          ) >= gap_pct)) begin
        longint unsigned a;
        a = (pending[0].addr >> BEAT_SHIFT) + longint'(beat);
        port.beat_valid <= 1'b1;
        port.beat_data  <= mem.exists(a) ? mem[a] : {16{$urandom()}};
        port.beat_err   <= pending[0].err;
        port.beat_last  <= (beat == pending[0].beats - 1);
        if (beat == pending[0].beats - 1) begin
          void'(pending.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end else begin
        port.beat_valid <= 1'b0;
        port.beat_last  <= 1'b0;
        port.beat_data  <= {16{$urandom()}};
        port.beat_err   <= dma_err_e'($urandom_range(0, 2));
      end
    end
  end

endmodule
