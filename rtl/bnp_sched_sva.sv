// Bound checker of the tenant scheduler
module bnp_sched_sva
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch and board
    input logic                                                   dispatch,
    input logic [  JSLOT_W-1:0]                                   dispatch_jslot,
    input logic [  LAYER_W-1:0]                                   dispatch_layer,
    input logic [  FRAME_W-1:0]                                   dispatch_frame,
    input logic [ TENANT_W-1:0]                                   dispatch_tenant,
    input logic [  VTIME_W-1:0]                                   dispatch_start,
    input logic [  VTIME_W-1:0]                                   dispatch_finish,
    input logic [ CHARGE_W-1:0]                                   dispatch_charge,
    input logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0][FRAME_CNT_W-1:0] frames_done,
    input logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0]                  in_flight,
    input logic [JOB_SLOTS-1:0][FRAME_CNT_W-1:0]                  job_frames,
    input logic [JOB_SLOTS-1:0][LAYER_CNT_W-1:0]                  job_layers,
    input logic [JOB_SLOTS-1:0]                                   slot_valid,
    input logic [JOB_SLOTS-1:0]                                   slot_in_flight,

    // Fair queueing
    input logic [TENANTS-1:0]                candidate,
    input logic [TENANTS-1:0][  VTIME_W-1:0] finish_tag,
    input logic [VTIME_W-1:0]                virtual_time,
    input logic [TENANTS-1:0][RWEIGHT_W-1:0] rweight,

    // Jobs and completions
    input logic                       start_accept,
    input logic     [    JSLOT_W-1:0] start_jslot,
    input status_e                    start_status,
    input logic     [FRAME_CNT_W-1:0] start_frames,
    input logic     [LAYER_CNT_W-1:0] start_layers,
    input logic                       cpl_valid,
    input logic                       cpl_ready,
    input logic     [    JSLOT_W-1:0] cpl_jslot,
    input cpl_rec_t                   cpl_rec,
    input logic                       free_valid,
    input logic     [    JSLOT_W-1:0] free_jslot,
    input logic     [  JOB_SLOTS-1:0] slot_busy,

    // Containment
    input logic [TENANTS-1:0] abort,

    // Units and descriptor table
    input logic                                  cmd_valid,
    input step_cmd_t                             cmd,
    input logic      [STEP_UNITS-1:0]            done_error,
    input logic      [ STEP_TAGS-1:0]            tag_busy,
    input logic      [STEP_UNITS-1:0]            cmd_ready,
    input logic      [STEP_UNITS-1:0]            done_valid,
    input logic      [STEP_UNITS-1:0][TAG_W-1:0] done_tag,
    input logic                                  kill_valid,
    input logic      [     TAG_W-1:0]            kill_tag,
    input logic      [STEP_UNITS-1:0]            unit_cmd_valid,
    input logic      [STEP_UNITS-1:0]            unit_kill_valid,
    input logic      [STEP_UNITS-1:0][TAG_W-1:0] unit_kill_tag,
    input logic                                  desc_rd_valid,
    input logic                                  desc_rd_ready,
    input logic                                  desc_rd_data_valid
);

  // A finish tag is pulled up to LAG_LIMIT behind V, and V then moves by less than
  // one step charge before the next pull, so every tag stays within NEAR_LIMIT
  // behind V or STEP_LIMIT ahead of it
  localparam logic [VTIME_W-1:0] LAG_LIMIT = VTIME_W'(1) << (VTIME_W - 2);
  localparam logic [VTIME_W-1:0] STEP_LIMIT = VTIME_W'(1) << (CHARGE_W + RWEIGHT_W);
  localparam logic [VTIME_W-1:0] NEAR_LIMIT = LAG_LIMIT + STEP_LIMIT;

  // Step bookkeeping, from the unit interfaces alone
  logic [STEP_TAGS-1:0] step_busy;
  logic [STEP_TAGS-1:0][STEP_UNITS-1:0] step_owed;
  logic [STEP_TAGS-1:0] step_error;
  logic [STEP_TAGS-1:0][JSLOT_W-1:0] step_jslot;
  logic [STEP_TAGS-1:0][LAYER_W-1:0] step_layer;
  logic [STEP_TAGS-1:0][FRAME_W-1:0] step_frame;

  // Job bookkeeping
  logic [JOB_SLOTS-1:0] job_owned;
  logic [JOB_SLOTS-1:0] job_live;
  logic [JOB_SLOTS-1:0][FRAME_CNT_W-1:0] job_frame_count;
  logic [JOB_SLOTS-1:0][LAYER_CNT_W-1:0] job_layer_count;
  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0][MAX_FRAMES-1:0] done_map;
  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0][MAX_FRAMES-1:0] sent_map;
  logic [JSLOT_W-1:0] cmd_jslot;
  logic [STEP_TAGS-1:0] freed_busy;

  // Wait bookkeeping
  logic [TENANTS-1:0] tag_near;
  logic [TENANTS-1:0] entry;
  logic [TENANTS-1:0] waiting;
  logic [TENANTS-1:0] tracking;
  logic [TENANTS-1:0][TENANTS-1:0] served;
  logic [TENANTS-1:0] overtaken;

  logic [STEP_TAGS-1:0] tag_busy_prev;
  logic [JOB_SLOTS-1:0] slot_busy_prev;

  always_ff @(posedge clk) begin
    tag_busy_prev  <= tag_busy;
    slot_busy_prev <= slot_busy;
  end

  function automatic logic vtime_before(input logic [VTIME_W-1:0] a, input logic [VTIME_W-1:0] b);
    return a[VTIME_W-1] ^ b[VTIME_W-1] ^ (a[VTIME_W-2:0] < b[VTIME_W-2:0]);
  endfunction

  assign cmd_jslot = job_slot(cmd.tenant, cmd.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_busy <= '0;
      step_owed <= '0;
      step_error <= '0;
      step_jslot <= '0;
      step_layer <= '0;
      step_frame <= '0;
      job_owned <= '0;
      job_live <= '0;
      job_frame_count <= '0;
      job_layer_count <= '0;
      for (int j = 0; j < JOB_SLOTS; j++) begin
        done_map[j] <= '0;
        sent_map[j] <= '0;
      end
    end else begin
      for (int k = 0; k < STEP_TAGS; k++) begin
        logic [STEP_UNITS-1:0] reports;
        logic error_now;
        reports   = '0;
        error_now = 1'b0;
        for (int u = 0; u < STEP_UNITS; u++) begin
          if (done_valid[u] && (done_tag[u] == TAG_W'(k))) begin
            reports[u] = 1'b1;
            error_now  = error_now || done_error[u];
          end
        end
        if (step_busy[k]) begin
          step_owed[k]  <= step_owed[k] & ~reports;
          step_error[k] <= step_error[k] || error_now;
          if ((step_owed[k] & ~reports) == '0) begin
            step_busy[k] <= 1'b0;
            if (!step_error[k] && !error_now) begin
              done_map[step_jslot[k]][step_layer[k]][step_frame[k]] <= 1'b1;
            end
          end
          if (error_now) begin
            job_live[step_jslot[k]] <= 1'b0;
          end
        end
      end
      if (cmd_valid) begin
        step_busy[cmd.tag] <= 1'b1;
        step_owed[cmd.tag] <= '1;
        step_error[cmd.tag] <= 1'b0;
        step_jslot[cmd.tag] <= cmd_jslot;
        step_layer[cmd.tag] <= cmd.layer;
        step_frame[cmd.tag] <= cmd.frame;
        sent_map[cmd_jslot][cmd.layer][cmd.frame] <= 1'b1;
      end
      if (free_valid) begin
        job_owned[free_jslot] <= 1'b0;
      end
      if (start_accept) begin
        job_owned[start_jslot] <= 1'b1;
        job_live[start_jslot] <= start_status == ST_OK;
        job_frame_count[start_jslot] <= start_frames;
        job_layer_count[start_jslot] <= start_layers;
        done_map[start_jslot] <= '0;
        sent_map[start_jslot] <= '0;
      end
    end
  end

  // A step goes out only for a live job of a tenant not aborted, within the job's
  // layers and frames, after (l-1,t) and (l,t-1) are done, once, on a free tag
  a_board_live :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      job_owned[cmd_jslot] && job_live[cmd_jslot] && !abort[cmd.tenant]);

  a_board_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      (LAYER_CNT_W'(cmd.layer) < job_layer_count[cmd_jslot])
      && (FRAME_CNT_W'(cmd.frame) < job_frame_count[cmd_jslot]));

  a_board_below :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      (cmd.layer == '0) || done_map[cmd_jslot][cmd.layer-1][cmd.frame]);

  a_board_before :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      (cmd.frame == '0) || done_map[cmd_jslot][cmd.layer][cmd.frame-1]);

  a_board_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      !sent_map[cmd_jslot][cmd.layer][cmd.frame]);

  a_board_tag :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !step_busy[cmd.tag]);

  // A slot goes back to the fetcher with none of its steps in flight
  always_comb begin
    for (int k = 0; k < STEP_TAGS; k++) begin
      freed_busy[k] = free_valid && step_busy[k] && (step_jslot[k] == free_jslot);
    end
  end

  a_board_free :
  assert property (@(posedge clk) disable iff (!rst_n) freed_busy == '0);

  // Wavefront rule on the board as it stands at dispatch
  a_wavefront :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |->
      slot_valid[dispatch_jslot]
      && (LAYER_CNT_W'(dispatch_layer) < job_layers[dispatch_jslot])
      && !in_flight[dispatch_jslot][dispatch_layer]
      && (frames_done[dispatch_jslot][dispatch_layer] == FRAME_CNT_W'(dispatch_frame))
      && (FRAME_CNT_W'(dispatch_frame) < job_frames[dispatch_jslot])
      && ((dispatch_layer == '0)
          || (frames_done[dispatch_jslot][dispatch_layer-1] > FRAME_CNT_W'(dispatch_frame))));

  // Start tags never run behind the virtual time
  a_vtime_forward :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> !vtime_before(
      dispatch_start, virtual_time
  ));

  // Finish tag from the rweight in force in the dispatch cycle
  a_finish_rweight :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |->
      dispatch_finish == dispatch_start
      + VTIME_W'(dispatch_charge) * VTIME_W'(rweight[dispatch_tenant]));

  // No finish tag wraps against V
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      tag_near[t] = ((finish_tag[t] - virtual_time) < STEP_LIMIT)
          || ((virtual_time - finish_tag[t]) < NEAR_LIMIT);
    end
  end

  a_tag_near :
  assert property (@(posedge clk) disable iff (!rst_n) &tag_near);

  // Wait bound. A tenant waits from the first cycle in which it is a candidate
  // without debt, and every other tenant is dispatched at most once until it is.
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      entry[t] = (virtual_time - finish_tag[t]) < NEAR_LIMIT;
      waiting[t] = candidate[t] && (tracking[t] || entry[t]);
      overtaken[t] = cmd_valid && waiting[t] && (cmd.tenant != TENANT_W'(t))
          && served[t][cmd.tenant];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= '0;
      served   <= '0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (!waiting[t] || (cmd_valid && (cmd.tenant == TENANT_W'(t)))) begin
          tracking[t] <= 1'b0;
          served[t]   <= '0;
        end else begin
          tracking[t] <= 1'b1;
          if (cmd_valid) begin
            served[t][cmd.tenant] <= 1'b1;
          end
        end
      end
    end
  end

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) overtaken == '0);

  // Step handshake
  a_cmd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> (&cmd_ready) && !(&tag_busy));

  for (genvar u = 0; u < STEP_UNITS; u++) begin : g_unit
    a_done_tag :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[u] |-> tag_busy[done_tag[u]]);
  end

  a_kill_tag :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> tag_busy_prev[kill_tag]);

  // Every unit of both engines sees the same dispatch and kill
  a_cmd_all :
  assert property (@(posedge clk) disable iff (!rst_n) unit_cmd_valid == {STEP_UNITS{cmd_valid}});

  a_kill_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_kill_valid == {STEP_UNITS{kill_valid}}
      && (!kill_valid || unit_kill_tag == {STEP_UNITS{kill_tag}}));

  // Descriptor table answers one cycle after the read
  a_desc_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_rd_valid && desc_rd_ready |=> desc_rd_data_valid);

  // Jobs and completions
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> !slot_valid[start_jslot]);

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_rec
  ) && $stable(
      cpl_jslot
  ));

  a_cpl_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cpl_valid
  ) |-> !slot_in_flight[cpl_jslot] && !slot_busy_prev[cpl_jslot]);

  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !slot_valid[free_jslot]);

endmodule

// Unit vectors in step_unit_e order, written out for the two engines
bind bnp_sched bnp_sched_sva u_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch(dispatch),
    .dispatch_jslot(dispatch_jslot),
    .dispatch_layer(dispatch_layer),
    .dispatch_frame(dispatch_frame),
    .dispatch_tenant(dispatch_tenant),
    .dispatch_start(dispatch_start),
    .dispatch_finish(dispatch_finish),
    .dispatch_charge(dispatch_charge),
    .frames_done(frames_done),
    .in_flight(in_flight),
    .job_frames(job_frames),
    .job_layers(job_layers),
    .slot_valid(slot_valid),
    .slot_in_flight(slot_in_flight),
    .candidate(candidate),
    .finish_tag(finish_tag),
    .virtual_time(virtual_time),
    .rweight(cfg.rweight),
    .start_accept(start_accept),
    .start_jslot(start_jslot),
    .start_status(job.start_status),
    .start_frames(job.start_info.frames),
    .start_layers(job.start_info.layers),
    .cpl_valid(cpl_valid_q),
    .cpl_ready(cpl.ready),
    .cpl_jslot(cpl_jslot_q),
    .cpl_rec(cpl_rec_q),
    .free_valid(free_valid_q),
    .free_jslot(free_jslot_q),
    .slot_busy(dmactl.slot_busy),
    .abort(ctrl.abort),
    .cmd_valid(step_opbuf.cmd_valid),
    .cmd(step_opbuf.cmd),
    .done_error({
      step_cell[1].done_status != ST_OK,
      step_act[1].done_status != ST_OK,
      step_mac[1].done_status != ST_OK,
      step_cell[0].done_status != ST_OK,
      step_act[0].done_status != ST_OK,
      step_mac[0].done_status != ST_OK,
      step_state.done_status != ST_OK,
      step_wdec.done_status != ST_OK,
      step_opbuf.done_status != ST_OK
    }),
    .tag_busy(tag_busy),
    .cmd_ready({
      step_cell[1].cmd_ready,
      step_act[1].cmd_ready,
      step_mac[1].cmd_ready,
      step_cell[0].cmd_ready,
      step_act[0].cmd_ready,
      step_mac[0].cmd_ready,
      step_state.cmd_ready,
      step_wdec.cmd_ready,
      step_opbuf.cmd_ready
    }),
    .done_valid({
      step_cell[1].done_valid,
      step_act[1].done_valid,
      step_mac[1].done_valid,
      step_cell[0].done_valid,
      step_act[0].done_valid,
      step_mac[0].done_valid,
      step_state.done_valid,
      step_wdec.done_valid,
      step_opbuf.done_valid
    }),
    .done_tag({
      step_cell[1].done_tag,
      step_act[1].done_tag,
      step_mac[1].done_tag,
      step_cell[0].done_tag,
      step_act[0].done_tag,
      step_mac[0].done_tag,
      step_state.done_tag,
      step_wdec.done_tag,
      step_opbuf.done_tag
    }),
    .kill_valid(step_opbuf.kill_valid),
    .kill_tag(step_opbuf.kill_tag),
    .unit_cmd_valid({
      step_cell[1].cmd_valid,
      step_act[1].cmd_valid,
      step_mac[1].cmd_valid,
      step_cell[0].cmd_valid,
      step_act[0].cmd_valid,
      step_mac[0].cmd_valid,
      step_state.cmd_valid,
      step_wdec.cmd_valid,
      step_opbuf.cmd_valid
    }),
    .unit_kill_valid({
      step_cell[1].kill_valid,
      step_act[1].kill_valid,
      step_mac[1].kill_valid,
      step_cell[0].kill_valid,
      step_act[0].kill_valid,
      step_mac[0].kill_valid,
      step_state.kill_valid,
      step_wdec.kill_valid,
      step_opbuf.kill_valid
    }),
    .unit_kill_tag({
      step_cell[1].kill_tag,
      step_act[1].kill_tag,
      step_mac[1].kill_tag,
      step_cell[0].kill_tag,
      step_act[0].kill_tag,
      step_mac[0].kill_tag,
      step_state.kill_tag,
      step_wdec.kill_tag,
      step_opbuf.kill_tag
    }),
    .desc_rd_valid(desc.rd_valid),
    .desc_rd_ready(desc.rd_ready),
    .desc_rd_data_valid(desc.rd_data_valid)
);
