// Request side of the state writer. Sealed runs of the three rings are taken round
// robin into one request register and sent on the state-write client. Each request
// leaves a data job that reads its beats out of the ring through a two-entry skid,
// and responses come back in request order with up to 16 in flight.
module bnp_state_issue
  import bnp_pkg::*;
#(
    parameter int QUEUE = 2,
    parameter int DESTS = 3,
    parameter int RING_W = 6,
    parameter int BEATS_W = 5,
    parameter int ADDR_LOW_W = 24,
    parameter int H_W = STREAMS * W8_W,
    parameter int C_W = STREAMS * CELL_W
) (
    input logic clk,
    input logic rst_n,
    bnp_dma_wr_if.client st_wr,

    input logic [QUEUE-1:0] slot_drop,
    input logic [QUEUE-1:0][TENANT_W-1:0] slot_tenant,
    input logic [QUEUE-1:0][SLOT_W-1:0] slot_job_slot,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_h_addr,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_out_addr,
    input logic [QUEUE-1:0][AXI_ADDR_W-1:0] slot_c_addr,
    input logic [QUEUE-1:0][STREAMS-1:0] slot_active_mask,

    // Oldest sealed run of each ring
    input  logic [DESTS-1:0]                 sealed_ready,
    input  logic [DESTS-1:0]                 sealed_owner,
    input  logic [DESTS-1:0][ADDR_LOW_W-1:0] sealed_addr_low,
    input  logic [DESTS-1:0]                 sealed_addr_carry,
    input  logic [DESTS-1:0][   BEATS_W-1:0] sealed_beats,
    output logic [DESTS-1:0]                 sealed_pop,

    // Ring reads
    input  logic [DESTS-1:0]           ring_write,
    output logic [DESTS-1:0]           ring_read,
    output logic [DESTS-1:0][RING_W:0] ring_head,
    input  logic [  H_W-1:0]           h_rdata,
    input  logic [  H_W-1:0]           out_rdata,
    input  logic [  C_W-1:0]           c_rdata,

    // Runs that end without a write, and responses
    output logic     skip_valid,
    output logic     skip_owner,
    output logic     resp_valid,
    output logic     resp_owner,
    output logic     write_err_valid,
    output dma_err_e write_err
);

  localparam int D_H = 0;
  localparam int D_OUT = 1;
  localparam int D_C = 2;
  localparam int FILL_W = RING_W + 1;
  localparam int DATAQ = 4;
  localparam int DATAQ_W = $clog2(DATAQ);
  localparam int INFLIGHT = AXI_MAX_WRITES;
  localparam int INFLIGHT_W = $clog2(INFLIGHT);

  typedef struct packed {
    logic [1:0] dest;
    logic owner;
    logic skip;
    logic [BEATS_W-1:0] beats;
  } data_job_t;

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
  logic take_owner;
  logic [AXI_ADDR_W-1:ADDR_LOW_W] take_high;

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

  // Request address: the low part and its carry were added when the run was sealed
  assign take_owner = sealed_owner[pick];

  always_comb begin
    case (pick)
      2'(D_H):   take_high = slot_h_addr[take_owner][AXI_ADDR_W-1:ADDR_LOW_W];
      2'(D_OUT): take_high = slot_out_addr[take_owner][AXI_ADDR_W-1:ADDR_LOW_W];
      default:   take_high = slot_c_addr[take_owner][AXI_ADDR_W-1:ADDR_LOW_W];
    endcase
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      req_skip <= slot_drop[take_owner];
      req_dest <= pick;
      req_owner <= take_owner;
      req_beats <= sealed_beats[pick];
      st_wr.req.addr <= {
        take_high + (AXI_ADDR_W - ADDR_LOW_W)'(sealed_addr_carry[pick]), sealed_addr_low[pick]
      };
      st_wr.req.beats_m1 <= AXI_LEN_W'(sealed_beats[pick] - 1'b1);
      st_wr.req.tenant <= slot_tenant[take_owner];
      st_wr.req.slot <= slot_job_slot[take_owner];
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

  for (genvar d = 0; d < DESTS; d++) begin : g_read
    assign ring_read[d] = data_read && (data_head.dest == 2'(d));
  end

  assign skip_valid = data_skip;
  assign skip_owner = data_head.owner;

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
  assign resp_valid = st_wr.resp_valid;
  assign resp_owner = resp_owner_fifo[resp_rd_ptr];
  assign write_err_valid = st_wr.resp_valid && (st_wr.resp_err != DE_OK) && !slot_drop[resp_owner];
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

endmodule
