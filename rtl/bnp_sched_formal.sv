// Scheduler properties in forms that Yosys reads, for SymbiYosys
module bnp_sched_formal
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch and board
    input logic                                                   dispatch,
    input logic [ TENANT_W-1:0]                                   dispatch_tenant,
    input logic [  JSLOT_W-1:0]                                   dispatch_jslot,
    input logic [  LAYER_W-1:0]                                   dispatch_layer,
    input logic [  FRAME_W-1:0]                                   dispatch_frame,
    input logic [  VTIME_W-1:0]                                   dispatch_start,
    input logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0][FRAME_CNT_W-1:0] frames_done,
    input logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0]                  in_flight,
    input logic [JOB_SLOTS-1:0][FRAME_CNT_W-1:0]                  job_frames,
    input logic [JOB_SLOTS-1:0][LAYER_CNT_W-1:0]                  job_layers,
    input logic [JOB_SLOTS-1:0]                                   slot_valid,
    input logic [JOB_SLOTS-1:0]                                   slot_in_flight,

    // Fair queueing
    input logic [TENANTS-1:0]              candidate,
    input logic [TENANTS-1:0][VTIME_W-1:0] finish_tag,
    input logic [VTIME_W-1:0]              virtual_time,

    // Jobs and completions
    input logic                     start_accept,
    input logic     [  JSLOT_W-1:0] start_jslot,
    input logic                     cpl_valid,
    input logic                     cpl_ready,
    input logic     [  JSLOT_W-1:0] cpl_jslot,
    input cpl_rec_t                 cpl_rec,
    input logic                     free_valid,
    input logic     [  JSLOT_W-1:0] free_jslot,
    input logic     [JOB_SLOTS-1:0] slot_busy,

    // Units and descriptor table
    input logic [ STEP_TAGS-1:0]            tag_busy,
    input logic [STEP_UNITS-1:0]            cmd_ready,
    input logic [STEP_UNITS-1:0]            done_valid,
    input logic [STEP_UNITS-1:0][TAG_W-1:0] done_tag,
    input logic                             kill_valid,
    input logic [     TAG_W-1:0]            kill_tag,
    input logic                             desc_rd_valid,
    input logic                             desc_rd_ready,
    input logic                             desc_rd_data_valid
);

  logic [TENANTS-1:0] tracking;
  logic [TENANTS-1:0] grace_used;
  logic [TENANTS-1:0][TENANTS-1:0] served;
  logic [STEP_TAGS-1:0] tag_busy_prev;
  logic [JOB_SLOTS-1:0] slot_busy_prev;
  logic cpl_valid_prev;
  logic cpl_ready_prev;
  cpl_rec_t cpl_rec_prev;
  logic [JSLOT_W-1:0] cpl_jslot_prev;
  logic read_prev;
  logic rst_prev;

  function automatic logic vtime_before(input logic [VTIME_W-1:0] a, input logic [VTIME_W-1:0] b);
    return a[VTIME_W-1] ^ b[VTIME_W-1] ^ (a[VTIME_W-2:0] < b[VTIME_W-2:0]);
  endfunction

  always_ff @(posedge clk) begin
    tag_busy_prev <= tag_busy;
    slot_busy_prev <= slot_busy;
    cpl_valid_prev <= cpl_valid;
    cpl_ready_prev <= cpl_ready;
    cpl_rec_prev <= cpl_rec;
    cpl_jslot_prev <= cpl_jslot;
    read_prev <= desc_rd_valid && desc_rd_ready;
    rst_prev <= rst_n;
  end

  // Same wait-bound bookkeeping as the simulation checker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= '0;
      grace_used <= '0;
      served <= '0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (!candidate[t] || (dispatch && (dispatch_tenant == TENANT_W'(t)))) begin
          tracking[t] <= 1'b0;
          grace_used[t] <= 1'b0;
          served[t] <= '0;
        end else if (!tracking[t]) begin
          tracking[t] <= !vtime_before(virtual_time, finish_tag[t]);
        end else if (dispatch) begin
          if (!grace_used[t]) begin
            grace_used[t] <= 1'b1;
          end else begin
            served[t][dispatch_tenant] <= 1'b1;
          end
        end
      end
    end
  end

  // Wavefront rule and virtual time
  always @(posedge clk) begin
    if (rst_n && dispatch) begin
      assert (slot_valid[dispatch_jslot]);
      assert (LAYER_CNT_W'(dispatch_layer) < job_layers[dispatch_jslot]);
      assert (!in_flight[dispatch_jslot][dispatch_layer]);
      assert (frames_done[dispatch_jslot][dispatch_layer] == FRAME_CNT_W'(dispatch_frame));
      assert (FRAME_CNT_W'(dispatch_frame) < job_frames[dispatch_jslot]);
      assert ((dispatch_layer == '0)
          || (frames_done[dispatch_jslot][dispatch_layer-1] > FRAME_CNT_W'(dispatch_frame)));
      assert (!vtime_before(dispatch_start, virtual_time));
      assert ((&cmd_ready) && !(&tag_busy));
    end
  end

  // Wait bound
  always @(posedge clk) begin
    for (int t = 0; t < TENANTS; t++) begin
      if (rst_n && dispatch && tracking[t] && grace_used[t] && candidate[t]
          && (dispatch_tenant != TENANT_W'(t))) begin
        assert (!served[t][dispatch_tenant]);
      end
    end
  end

  // Units, table and fetcher keep their side of the protocol
  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < STEP_UNITS; u++) begin
        if (done_valid[u]) begin
          assume (tag_busy[done_tag[u]]);
        end
      end
      if (read_prev && rst_prev) begin
        assume (desc_rd_data_valid);
      end
      if (start_accept) begin
        assume (!slot_valid[start_jslot]);
      end
    end
  end

  // Handshakes
  always @(posedge clk) begin
    if (rst_n) begin
      if (kill_valid && rst_prev) begin
        assert (tag_busy_prev[kill_tag]);
      end
      if (rst_prev && cpl_valid_prev && !cpl_ready_prev) begin
        assert (cpl_valid && (cpl_rec == cpl_rec_prev) && (cpl_jslot == cpl_jslot_prev));
      end
      if (rst_prev && cpl_valid && !cpl_valid_prev) begin
        assert (!slot_in_flight[cpl_jslot] && !slot_busy_prev[cpl_jslot]);
      end
      if (free_valid) begin
        assert (!slot_valid[free_jslot]);
      end
    end
  end

endmodule

bind bnp_sched bnp_sched_formal u_sched_formal (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch(dispatch),
    .dispatch_tenant(dispatch_tenant),
    .dispatch_jslot(dispatch_jslot),
    .dispatch_layer(dispatch_layer),
    .dispatch_frame(dispatch_frame),
    .dispatch_start(dispatch_start),
    .frames_done(frames_done),
    .in_flight(in_flight),
    .job_frames(job_frames),
    .job_layers(job_layers),
    .slot_valid(slot_valid),
    .slot_in_flight(slot_in_flight),
    .candidate(candidate),
    .finish_tag(finish_tag),
    .virtual_time(virtual_time),
    .start_accept(start_accept),
    .start_jslot(start_jslot),
    .cpl_valid(cpl_valid_q),
    .cpl_ready(cpl.ready),
    .cpl_jslot(cpl_jslot_q),
    .cpl_rec(cpl_rec_q),
    .free_valid(free_valid_q),
    .free_jslot(free_jslot_q),
    .slot_busy(dmactl.slot_busy),
    .tag_busy(tag_busy),
    .cmd_ready({
      step_state.cmd_ready,
      step_cell.cmd_ready,
      step_act.cmd_ready,
      step_mac.cmd_ready,
      step_wdec.cmd_ready,
      step_opbuf.cmd_ready
    }),
    .done_valid({
      step_state.done_valid,
      step_cell.done_valid,
      step_act.done_valid,
      step_mac.done_valid,
      step_wdec.done_valid,
      step_opbuf.done_valid
    }),
    .done_tag({
      step_state.done_tag,
      step_cell.done_tag,
      step_act.done_tag,
      step_mac.done_tag,
      step_wdec.done_tag,
      step_opbuf.done_tag
    }),
    .kill_valid(step_opbuf.kill_valid),
    .kill_tag(step_opbuf.kill_tag),
    .desc_rd_valid(desc.rd_valid),
    .desc_rd_ready(desc.rd_ready),
    .desc_rd_data_valid(desc.rd_data_valid)
);
