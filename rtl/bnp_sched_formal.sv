// Scheduler properties in forms that Yosys reads, for SymbiYosys
module bnp_sched_formal
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetcher
    input logic                      start_valid,
    input logic                      start_accept,
    input logic    [    JSLOT_W-1:0] start_jslot,
    input status_e                   start_status,
    input logic    [FRAME_CNT_W-1:0] start_frames,
    input logic    [LAYER_CNT_W-1:0] start_layers,
    input logic                      free_valid,
    input logic    [    JSLOT_W-1:0] free_jslot,

    // Containment
    input logic [TENANTS-1:0] abort,
    input logic [TENANTS-1:0] clear,

    // Step commands and reports
    input logic                                  cmd_valid,
    input step_cmd_t                             cmd,
    input logic      [STEP_UNITS-1:0]            done_valid,
    input logic      [STEP_UNITS-1:0][TAG_W-1:0] done_tag,
    input logic      [STEP_UNITS-1:0]            done_error,

    // Descriptor table
    input logic desc_rd_valid,
    input logic desc_rd_ready,
    input logic desc_rd_data_valid,

    // Fair queueing
    input logic [TENANTS-1:0]              candidate,
    input logic [TENANTS-1:0][VTIME_W-1:0] finish_tag,
    input logic [VTIME_W-1:0]              virtual_time,
    input logic [VTIME_W-1:0]              dispatch_start,
    input logic [VTIME_W-1:0]              dispatch_finish,

    // Scheduler state for the inductive invariants
    input logic                                                   dispatch,
    input logic [  JSLOT_W-1:0]                                   dispatch_jslot,
    input logic [  LAYER_W-1:0]                                   dispatch_layer,
    input logic [  FRAME_W-1:0]                                   dispatch_frame,
    input logic [JOB_SLOTS-1:0]                                   slot_valid,
    input logic [JOB_SLOTS-1:0]                                   slot_stop,
    input logic [JOB_SLOTS-1:0]                                   slot_failing,
    input logic [JOB_SLOTS-1:0]                                   slot_in_flight,
    input logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0][FRAME_CNT_W-1:0] frames_done,
    input logic [JOB_SLOTS-1:0][ MAX_LAYERS-1:0]                  in_flight,
    input logic [JOB_SLOTS-1:0][FRAME_CNT_W-1:0]                  job_frames,
    input logic [JOB_SLOTS-1:0][LAYER_CNT_W-1:0]                  job_layers,
    input logic                                                   cpl_valid,
    input logic [  JSLOT_W-1:0]                                   cpl_jslot,
    input logic [STEP_TAGS-1:0]                                   tag_busy,
    input logic [STEP_TAGS-1:0][    JSLOT_W-1:0]                  tag_jslot,
    input logic [STEP_TAGS-1:0][    LAYER_W-1:0]                  tag_layer,
    input logic [STEP_TAGS-1:0][    FRAME_W-1:0]                  tag_frame,
    input logic [STEP_TAGS-1:0][ STEP_UNITS-1:0]                  tag_reported,
    input logic [STEP_TAGS-1:0]                                   tag_failed,
    input logic [STEP_TAGS-1:0]                                   tag_note,
    input logic                                                   staged_valid,
    input logic                                                   staged_match,
    input logic [ TENANT_W-1:0]                                   staged_tenant,
    input logic [   SLOT_W-1:0]                                   staged_slot,
    input logic                                                   build_valid,
    input logic [ TENANT_W-1:0]                                   build_tenant,
    input logic [   SLOT_W-1:0]                                   build_slot,
    input logic [  VTIME_W-1:0]                                   build_start,
    input logic [ TENANT_W-1:0]                                   last_tenant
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
  logic read_prev;

  // Wait bookkeeping
  logic [TENANTS-1:0] tag_near;
  logic [TENANTS-1:0] entry;
  logic [TENANTS-1:0] waiting;
  logic [TENANTS-1:0] tracking;
  logic [TENANTS-1:0][TENANTS-1:0] served;
  logic [TENANTS-1:0] served_any;
  logic [TENANTS-1:0] overtaken;
  logic [STEP_TAGS-1:0] freed_busy;

  assign cmd_jslot = job_slot(cmd.tenant, cmd.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_prev <= 1'b0;
    end else begin
      read_prev <= desc_rd_valid && desc_rd_ready;
    end
  end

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
      done_map <= '0;
      sent_map <= '0;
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

  // A tenant waits from the first cycle in which it is a candidate without debt, and
  // every other tenant is dispatched at most once until it is. That includes a step
  // picked before the tenant reached the comparison tree.
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      tag_near[t] = ((finish_tag[t] - virtual_time) < STEP_LIMIT)
          || ((virtual_time - finish_tag[t]) < NEAR_LIMIT);
      entry[t] = (virtual_time - finish_tag[t]) < NEAR_LIMIT;
      waiting[t] = candidate[t] && (tracking[t] || entry[t]);
      served_any[t] = |served[t];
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

  // Fetcher, descriptor table and units keep their side of the protocol
  always @(*) begin
    if (rst_n) begin
      if (start_valid) begin
        assume (!job_owned[start_jslot]);
        if (start_status == ST_OK) begin
          assume ((start_frames != '0) && (start_frames <= FRAME_CNT_W'(MAX_FRAMES)));
          assume ((start_layers != '0) && (start_layers <= LAYER_CNT_W'(MAX_LAYERS)));
        end
      end
      assume (desc_rd_data_valid == read_prev);
      for (int t = 0; t < TENANTS; t++) begin
        if (clear[t]) begin
          assume (abort[t] && (job_owned[SLOTS*t+:SLOTS] == '0));
        end
      end
      for (int u = 0; u < STEP_UNITS; u++) begin
        if (done_valid[u]) begin
          assume (step_busy[done_tag[u]] && step_owed[done_tag[u]][u]);
        end
      end
    end
  end

  // Wavefront rule
  always @(*) begin
    if (rst_n && cmd_valid) begin
      board_live : assert (job_owned[cmd_jslot] && job_live[cmd_jslot] && !abort[cmd.tenant]);
      board_bounds :
      assert ((LAYER_CNT_W'(cmd.layer) < job_layer_count[cmd_jslot])
          && (FRAME_CNT_W'(cmd.frame) < job_frame_count[cmd_jslot]));
      board_below : assert ((cmd.layer == '0) || done_map[cmd_jslot][cmd.layer-1][cmd.frame]);
      board_before : assert ((cmd.frame == '0) || done_map[cmd_jslot][cmd.layer][cmd.frame-1]);
      board_once : assert (!sent_map[cmd_jslot][cmd.layer][cmd.frame]);
      board_tag : assert (!step_busy[cmd.tag]);
    end
  end

  // A slot goes back to the fetcher with none of its steps in flight
  always_comb begin
    for (int k = 0; k < STEP_TAGS; k++) begin
      freed_busy[k] = free_valid && step_busy[k] && (step_jslot[k] == free_jslot);
    end
  end

  always @(*) begin
    if (rst_n) begin
      board_free : assert (freed_busy == '0);
    end
  end

  // Wait bound
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      overtaken[t] = cmd_valid && waiting[t] && (cmd.tenant != TENANT_W'(t))
          && served[t][cmd.tenant];
    end
  end

  always @(*) begin
    if (rst_n) begin
      wait_bound : assert (overtaken == '0);
      wait_near : assert (&tag_near);
    end
  end

  // Inductive invariants of the board proof: the tag table, the board and the slot
  // state agree with the bookkeeping above
  logic [STEP_TAGS-1:0] tag_ok;
  logic [STEP_TAGS-1:0][STEP_TAGS-1:0] tag_apart;
  logic [JOB_SLOTS-1:0] slot_owned;
  logic [JOB_SLOTS-1:0] slot_ok;
  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0] layer_ok;

  always_comb begin
    for (int k = 0; k < STEP_TAGS; k++) begin
      tag_ok[k] = !tag_busy[k] ? !step_busy[k] :
          in_flight[tag_jslot[k]][tag_layer[k]]
          && (frames_done[tag_jslot[k]][tag_layer[k]] == FRAME_CNT_W'(tag_frame[k]))
          && slot_valid[tag_jslot[k]]
          && (tag_jslot[k] == step_jslot[k]) && (tag_layer[k] == step_layer[k])
          && (tag_frame[k] == step_frame[k])
          && (tag_reported[k] == ~step_owed[k]) && (tag_failed[k] == step_error[k])
          && (step_busy[k] == !(&tag_reported[k]))
          && (step_busy[k] || step_error[k] || done_map[tag_jslot[k]][tag_layer[k]][tag_frame[k]])
          && !(step_error[k] && job_live[tag_jslot[k]])
          && (LAYER_CNT_W'(tag_layer[k]) < job_layer_count[tag_jslot[k]])
          && (FRAME_CNT_W'(tag_frame[k]) < job_frame_count[tag_jslot[k]])
          && !(tag_failed[k] && !tag_note[k] && !slot_stop[tag_jslot[k]]);
      tag_ok[k] = tag_ok[k] && (!tag_note[k] || (tag_failed[k] && slot_valid[tag_jslot[k]]
          && !job_live[tag_jslot[k]]));
      for (int m = 0; m < STEP_TAGS; m++) begin
        tag_apart[k][m] = (k == m) || !tag_busy[k] || !tag_busy[m]
            || (tag_jslot[k] != tag_jslot[m]) || (tag_layer[k] != tag_layer[m]);
      end
    end
    for (int j = 0; j < JOB_SLOTS; j++) begin
      slot_owned[j] = (job_owned[j] == (slot_valid[j] || (free_valid && (free_jslot == JSLOT_W'(j)))))
          && (!(free_valid && (free_jslot == JSLOT_W'(j))) || !slot_valid[j])
          && (!(cpl_valid && (cpl_jslot == JSLOT_W'(j))) || slot_valid[j]);
      slot_ok[j] = (job_frames[j] == job_frame_count[j]) && (job_layers[j] == job_layer_count[j])
          && (!slot_valid[j] || (job_live[j] == !(slot_stop[j] || slot_failing[j])))
          && (!job_live[j] || ((job_frame_count[j] != '0)
          && (job_frame_count[j] <= FRAME_CNT_W'(MAX_FRAMES)) && (job_layer_count[j] != '0)
          && (job_layer_count[j] <= LAYER_CNT_W'(MAX_LAYERS))))
          && (!(cpl_valid && (cpl_jslot == JSLOT_W'(j))) || !slot_in_flight[j]);
      for (int l = 0; l < MAX_LAYERS; l++) begin
        logic held;
        held = 1'b0;
        for (int k = 0; k < STEP_TAGS; k++) begin
          held = held || (tag_busy[k] && (tag_jslot[k] == JSLOT_W'(j))
              && (tag_layer[k] == LAYER_W'(l)));
        end
        layer_ok[j][l] = (in_flight[j][l] == held)
            && (!job_live[j] || (frames_done[j][l] <= job_frame_count[j]));
        for (int t = 0; t < MAX_FRAMES; t++) begin
          if (FRAME_CNT_W'(t) < frames_done[j][l]) begin
            layer_ok[j][l] = layer_ok[j][l] && done_map[j][l][t];
          end else if (job_live[j] && (FRAME_CNT_W'(t) == frames_done[j][l])) begin
            layer_ok[j][l] = layer_ok[j][l] && (sent_map[j][l][t] == in_flight[j][l]);
          end else if (job_live[j]) begin
            layer_ok[j][l] = layer_ok[j][l] && !sent_map[j][l][t];
          end
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      board_tags : assert ((&tag_ok) && (&tag_apart));
      board_slots : assert (&slot_ok);
      jobs_owned : assert (&slot_owned);
      board_layers : assert (&layer_ok);
      staged_command : assert (!staged_valid || staged_match);
      if (dispatch) begin
        board_ready :
        assert (slot_valid[dispatch_jslot]
            && (LAYER_CNT_W'(dispatch_layer) < job_layers[dispatch_jslot])
            && !in_flight[dispatch_jslot][dispatch_layer]
            && (frames_done[dispatch_jslot][dispatch_layer] == FRAME_CNT_W'(dispatch_frame))
            && (FRAME_CNT_W'(dispatch_frame) < job_frames[dispatch_jslot])
            && ((dispatch_layer == '0)
            || (frames_done[dispatch_jslot][dispatch_layer-1] > FRAME_CNT_W'(dispatch_frame))));
      end
    end
  end

  // Inductive invariants of the wait proof: a waiting tenant stays without debt, and
  // a tenant served once sits ahead of V and was the last one dispatched
  function automatic logic [VTIME_W-1:0] start_of(input logic [VTIME_W-1:0] finish);
    logic [VTIME_W-1:0] ahead;
    ahead = finish - virtual_time;
    return ahead[VTIME_W-1] ? virtual_time : finish;
  endfunction

  logic [TENANTS-1:0] wait_ok;
  logic staged_ok;
  logic build_ok;

  always_comb begin
    logic [VTIME_W-1:0] staged_tag_start;
    logic [VTIME_W-1:0] build_tag_start;
    staged_tag_start = start_of(finish_tag[staged_tenant]);
    build_tag_start = start_of(finish_tag[build_tenant]);
    staged_ok = job_owned[{staged_tenant, staged_slot}] && (dispatch_start == staged_tag_start)
        && ((dispatch_finish - dispatch_start) < STEP_LIMIT);
    build_ok = job_owned[{build_tenant, build_slot}] && (build_start == build_tag_start);
  end

  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      wait_ok[t] = !served[t][t] && (!served_any[t] || tracking[t]);
      if (tracking[t]) begin
        wait_ok[t] = wait_ok[t] && ((virtual_time - finish_tag[t]) < NEAR_LIMIT);
        for (int u = 0; u < TENANTS; u++) begin
          if (served[t][u]) begin
            wait_ok[t] = wait_ok[t] && ((finish_tag[u] - virtual_time) < STEP_LIMIT)
                && (last_tenant == TENANT_W'(u));
          end
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      wait_tags : assert (&wait_ok);
      wait_staged : assert (!staged_valid || staged_ok);
      wait_build : assert (!build_valid || build_ok);
    end
  end

  // Reachability
  always @(*) begin
    if (rst_n) begin
      board_reach_first : cover (cmd_valid);
      board_reach_upper : cover (cmd_valid && (cmd.layer != '0));
      board_reach_later : cover (cmd_valid && (cmd.frame != '0));
      wait_reach_other :
      cover (cmd_valid && (|(waiting & ~(TENANTS'(1) << cmd.tenant) & ~served_any)));
      wait_reach_unseen :
      cover (cmd_valid && (|(waiting & ~(TENANTS'(1) << cmd.tenant) & ~tracking)));
      wait_reach_turn :
      cover (cmd_valid && (|(waiting & (TENANTS'(1) << cmd.tenant) & served_any)));
    end
  end

endmodule

// Unit vectors in step_unit_e order, written out for the two engines
bind bnp_sched bnp_sched_formal u_sched_formal (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(job.start_valid),
    .start_accept(start_accept),
    .start_jslot(start_jslot),
    .start_status(job.start_status),
    .start_frames(job.start_info.frames),
    .start_layers(job.start_info.layers),
    .free_valid(free_valid_q),
    .free_jslot(free_jslot_q),
    .abort(ctrl.abort),
    .clear(ctrl.clear),
    .cmd_valid(step_opbuf.cmd_valid),
    .cmd(step_opbuf.cmd),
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
    .desc_rd_valid(desc.rd_valid),
    .desc_rd_ready(desc.rd_ready),
    .desc_rd_data_valid(desc.rd_data_valid),
    .candidate(candidate),
    .finish_tag(finish_tag),
    .virtual_time(virtual_time),
    .dispatch_start(dispatch_start),
    .dispatch_finish(dispatch_finish),
    .dispatch(dispatch),
    .dispatch_jslot(dispatch_jslot),
    .dispatch_layer(dispatch_layer),
    .dispatch_frame(dispatch_frame),
    .slot_valid(slot_valid),
    .slot_stop(slot_stop),
    .slot_failing(slot_failing),
    .slot_in_flight(slot_in_flight),
    .frames_done(frames_done),
    .in_flight(in_flight),
    .job_frames(job_frames),
    .job_layers(job_layers),
    .cpl_valid(cpl_valid_q),
    .cpl_jslot(cpl_jslot_q),
    .tag_busy(tag_busy),
    .tag_jslot(u_step.tag_jslot),
    .tag_layer(u_step.tag_layer),
    .tag_frame(u_step.tag_frame),
    .tag_reported(u_step.tag_reported),
    .tag_failed(u_step.tag_failed),
    .tag_note(u_step.tag_note),
    .staged_valid(u_step.staged_valid),
    .staged_tenant(u_step.staged_id.tenant),
    .staged_slot(u_step.staged_id.slot),
    .build_valid(u_step.build_valid[0]),
    .build_tenant(u_step.build_id[0].tenant),
    .build_slot(u_step.build_id[0].slot),
    .build_start(u_step.build_start[0]),
    .last_tenant(u_fair.last_tenant),
    .staged_match((u_step.staged_cmd.tenant == u_step.staged_id.tenant)
        && (u_step.staged_cmd.slot == u_step.staged_id.slot)
        && (u_step.staged_cmd.layer == u_step.staged_id.layer)
        && (u_step.staged_cmd.frame == u_step.staged_id.frame))
);
