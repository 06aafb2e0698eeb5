// Tenant scheduler.
// Jobs from the fetcher take a job slot and their steps go onto the dependency
// board. Fair queueing picks the next step across tenants, the step unit sends
// it to the nine reporting units (three shared, three per row engine) and retires
// it to the board. A job that has run
// all its frames, failed or been aborted is completed here once nothing of it is
// in flight and the DMA has no traffic of its slot left, and its slot is freed.
module bnp_sched
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bnp_job_if.sched    job,
    bnp_desc_if.reader  desc,
    bnp_cfg_if.user     cfg,
    bnp_ctrl_if.sched   ctrl,
    bnp_dmactl_if.sched dmactl,
    bnp_cnt_if.sched    cnt,
    bnp_cpl_if.source   cpl,
    bnp_step_if.sched   step_opbuf,
    bnp_step_if.sched   step_wdec,
    bnp_step_if.sched   step_mac  [ENGINES],
    bnp_step_if.sched   step_act  [ENGINES],
    bnp_step_if.sched   step_cell [ENGINES],
    bnp_step_if.sched   step_state
);

  // Job slots
  logic start_ready_q;
  logic start_accept;
  logic [JSLOT_W-1:0] start_jslot;
  logic [JOB_SLOTS-1:0] slot_valid;
  logic [JOB_SLOTS-1:0] slot_stop;
  logic [JOB_SLOTS-1:0][JOB_ID_W-1:0] slot_job_id;
  status_e slot_status[JOB_SLOTS];
  field_e slot_field[JOB_SLOTS];
  logic [JOB_SLOTS-1:0][LAYER_W-1:0] slot_err_layer;
  logic [JOB_SLOTS-1:0][FRAME_W-1:0] slot_err_frame;
  logic [JOB_SLOTS-1:0] slot_aborted;
  logic [JOB_SLOTS-1:0] abort_slots;
  logic [JOB_SLOTS-1:0] slot_abort;
  logic [JOB_SLOTS-1:0] slot_silent;
  logic [JOB_SLOTS-1:0] slot_open;
  logic [JOB_SLOTS-1:0] slot_kill;
  logic [TENANTS-1:0] has_job;
  logic [TENANTS-1:0] tenant_work;
  logic [TENANTS-1:0] tenant_ok;

  // Board contents, fair queueing state and tags are also read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0][FRAME_CNT_W-1:0] frames_done;
  logic [JOB_SLOTS-1:0][MAX_LAYERS-1:0] in_flight;
  logic [JOB_SLOTS-1:0][FRAME_CNT_W-1:0] job_frames;
  logic [JOB_SLOTS-1:0][LAYER_CNT_W-1:0] job_layers;
  logic [TENANTS-1:0][VTIME_W-1:0] finish_tag;
  logic [VTIME_W-1:0] virtual_time;
  logic [FRAME_W-1:0] dispatch_frame;
  logic [STEP_TAGS-1:0] tag_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Board
  logic [JOB_SLOTS-1:0] slot_ready;
  logic [JOB_SLOTS-1:0][LAYER_W-1:0] slot_layer;
  logic [JOB_SLOTS-1:0][FRAME_W-1:0] slot_frame;
  logic [JOB_SLOTS-1:0] job_finished;

  // Pick
  logic pick_valid;
  logic [TENANT_W-1:0] pick_tenant;
  logic [SLOT_W-1:0] pick_slot;
  logic [LAYER_W-1:0] pick_layer;
  logic [FRAME_W-1:0] pick_frame;
  logic [VTIME_W-1:0] pick_start;
  logic [TENANTS-1:0] candidate;

  // Steps
  logic dispatch;
  logic [TENANT_W-1:0] dispatch_tenant;
  logic [SLOT_W-1:0] dispatch_slot;
  logic [JSLOT_W-1:0] dispatch_jslot;
  logic [LAYER_W-1:0] dispatch_layer;
  logic [VTIME_W-1:0] dispatch_start;
  logic [VTIME_W-1:0] dispatch_finish;
  logic [STEP_BYTES_W-1:0] dispatch_bytes;
  logic [CHARGE_W-1:0] dispatch_charge;
  logic retire_valid;
  logic [JSLOT_W-1:0] retire_jslot;
  logic [LAYER_W-1:0] retire_layer;
  logic retire_ok;
  logic failure_valid;
  logic [JSLOT_W-1:0] failure_jslot;
  status_e failure_status;
  logic [LAYER_W-1:0] failure_layer;
  logic [FRAME_W-1:0] failure_frame;
  logic [JOB_SLOTS-1:0] slot_in_flight;
  logic [JOB_SLOTS-1:0] slot_failing;

  // Completion
  logic [JOB_SLOTS-1:0] slot_ending;
  logic [JOB_SLOTS-1:0] end_pool;
  logic [JOB_SLOTS-1:0] end_masked;
  logic [JSLOT_W-1:0] end_pointer;
  logic [JSLOT_W-1:0] end_jslot;
  logic end_any;
  logic end_silent;
  logic cpl_valid_q;
  logic [JSLOT_W-1:0] cpl_jslot_q;
  cpl_rec_t cpl_rec_q;
  logic cpl_accept;
  logic free_valid_q;
  logic [JSLOT_W-1:0] free_jslot_q;

  function automatic logic [JSLOT_W-1:0] lowest_slot(input logic [JOB_SLOTS-1:0] mask);
    logic [JSLOT_W-1:0] index;
    index = '0;
    for (int s = JOB_SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        index = JSLOT_W'(s);
      end
    end
    return index;
  endfunction

  // Job intake
  assign job.start_ready = start_ready_q;
  assign start_accept = job.start_valid && start_ready_q;
  assign start_jslot = job_slot(job.start_tenant, job.start_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_ready_q <= 1'b0;
    end else begin
      start_ready_q <= 1'b1;
    end
  end

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_stop <= '0;
      slot_aborted <= '0;
      slot_job_id <= '0;
      slot_err_layer <= '0;
      slot_err_frame <= '0;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        slot_status[s] <= ST_OK;
        slot_field[s]  <= FLD_NONE;
      end
    end else begin
      slot_aborted <= slot_aborted | (slot_valid & abort_slots);
      if (failure_valid && slot_valid[failure_jslot] && !slot_stop[failure_jslot]) begin
        slot_stop[failure_jslot] <= 1'b1;
        slot_status[failure_jslot] <= failure_status;
        slot_field[failure_jslot] <= FLD_NONE;
        slot_err_layer[failure_jslot] <= failure_layer;
        slot_err_frame[failure_jslot] <= failure_frame;
      end
      if (start_accept) begin
        slot_valid[start_jslot] <= 1'b1;
        slot_stop[start_jslot] <= job.start_status != ST_OK;
        slot_aborted[start_jslot] <= 1'b0;
        slot_job_id[start_jslot] <= job.start_info.job_id;
        slot_status[start_jslot] <= job.start_status;
        slot_field[start_jslot] <= job.start_field;
        slot_err_layer[start_jslot] <= job.start_layer;
        slot_err_frame[start_jslot] <= '0;
      end
      if (cpl_accept) begin
        slot_valid[cpl_jslot_q] <= 1'b0;
      end else if (end_any && end_silent) begin
        slot_valid[end_jslot] <= 1'b0;
      end
    end
  end

  // A job that held its slot while its tenant's ABORT was set ends aborted, even if
  // ABORT is cleared before its end. A job whose record is already presented stays
  // closed, even if its abort is withdrawn in the meantime.
  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      has_job[t] = |slot_valid[SLOTS*t+:SLOTS];
      tenant_work[t] = has_job[t] && (cfg.weight[t] != '0) && !ctrl.abort[t];
      tenant_ok[t] = tenant_work[t] && dmactl.bucket_ok[t];
    end
    for (int s = 0; s < JOB_SLOTS; s++) begin
      abort_slots[s] = ctrl.abort[s/SLOTS];
      slot_abort[s] = abort_slots[s] || slot_aborted[s];
      slot_silent[s] = ctrl.silent[s/SLOTS];
      slot_open[s] = slot_valid[s] && !slot_stop[s] && !slot_abort[s] && !slot_failing[s]
          && !(cpl_valid_q && (cpl_jslot_q == JSLOT_W'(s)));
      slot_kill[s] = slot_stop[s] || slot_abort[s] || slot_failing[s];
    end
  end

  assign ctrl.jobs_idle = ~has_job;

  // Dependency board
  bnp_sched_board u_board (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_accept),
      .start_jslot   (start_jslot),
      .start_frames  (job.start_info.frames),
      .start_layers  (job.start_info.layers),
      .slot_open     (slot_open),
      .dispatch      (dispatch),
      .dispatch_jslot(dispatch_jslot),
      .dispatch_layer(dispatch_layer),
      .retire_valid  (retire_valid),
      .retire_jslot  (retire_jslot),
      .retire_layer  (retire_layer),
      .retire_ok     (retire_ok),
      .slot_ready    (slot_ready),
      .slot_layer    (slot_layer),
      .slot_frame    (slot_frame),
      .frames_done   (frames_done),
      .in_flight     (in_flight),
      .job_frames    (job_frames),
      .job_layers    (job_layers),
      .job_finished  (job_finished)
  );

  // Fair queueing
  bnp_sched_fair u_fair (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_ready     (slot_ready),
      .slot_layer     (slot_layer),
      .slot_frame     (slot_frame),
      .tenant_work    (tenant_work),
      .bucket_ok      (dmactl.bucket_ok),
      .clear          (ctrl.clear),
      .flush          (free_valid_q),
      .dispatch       (dispatch),
      .dispatch_tenant(dispatch_tenant),
      .dispatch_slot  (dispatch_slot),
      .dispatch_start (dispatch_start),
      .dispatch_finish(dispatch_finish),
      .pick_valid     (pick_valid),
      .pick_tenant    (pick_tenant),
      .pick_slot      (pick_slot),
      .pick_layer     (pick_layer),
      .pick_frame     (pick_frame),
      .pick_start     (pick_start),
      .candidate      (candidate),
      .finish_tag     (finish_tag),
      .virtual_time   (virtual_time)
  );

  // Dispatch and step completion
  bnp_sched_step u_step (
      .clk            (clk),
      .rst_n          (rst_n),
      .pick_valid     (pick_valid),
      .pick_tenant    (pick_tenant),
      .pick_slot      (pick_slot),
      .pick_layer     (pick_layer),
      .pick_frame     (pick_frame),
      .pick_start     (pick_start),
      .flush          (free_valid_q),
      .slot_open      (slot_open),
      .tenant_ok      (tenant_ok),
      .slot_kill      (slot_kill),
      .mask_write     (start_accept),
      .mask_jslot     (start_jslot),
      .mask_active    (job.start_info.active_mask),
      .mask_reset     (job.start_info.reset_mask),
      .rweight        (cfg.rweight),
      .desc           (desc),
      .step_opbuf     (step_opbuf),
      .step_wdec      (step_wdec),
      .step_state     (step_state),
      .step_mac       (step_mac),
      .step_act       (step_act),
      .step_cell      (step_cell),
      .dispatch       (dispatch),
      .dispatch_tenant(dispatch_tenant),
      .dispatch_slot  (dispatch_slot),
      .dispatch_jslot (dispatch_jslot),
      .dispatch_layer (dispatch_layer),
      .dispatch_frame (dispatch_frame),
      .dispatch_start (dispatch_start),
      .dispatch_finish(dispatch_finish),
      .dispatch_bytes (dispatch_bytes),
      .dispatch_charge(dispatch_charge),
      .retire_valid   (retire_valid),
      .retire_jslot   (retire_jslot),
      .retire_layer   (retire_layer),
      .retire_ok      (retire_ok),
      .failure_valid  (failure_valid),
      .failure_jslot  (failure_jslot),
      .failure_status (failure_status),
      .failure_layer  (failure_layer),
      .failure_frame  (failure_frame),
      .slot_in_flight (slot_in_flight),
      .slot_failing   (slot_failing),
      .tag_busy       (tag_busy)
  );

  // Bucket take and array-cycle charge
  assign dmactl.take_valid  = dispatch;
  assign dmactl.take_tenant = dispatch_tenant;
  assign dmactl.take_bytes  = dispatch_bytes;
  assign cnt.charge_valid   = dispatch;
  assign cnt.charge_tenant  = dispatch_tenant;
  assign cnt.charge_cycles  = dispatch_charge;

  // Wait-bound monitor
  bnp_sched_wait u_wait (
      .clk            (clk),
      .rst_n          (rst_n),
      .candidate      (candidate),
      .tenant_work    (tenant_work),
      .finish_tag     (finish_tag),
      .virtual_time   (virtual_time),
      .dispatch       (dispatch),
      .dispatch_tenant(dispatch_tenant),
      .dispatch_charge(dispatch_charge),
      .quantum        (cfg.quantum),
      .overrun        (ctrl.wait_overrun)
  );

  // Jobs ready to end. A slot that dispatches in this cycle still has its step
  // ahead of it, so it is held back.
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_ending[s] = slot_valid[s] && (job_finished[s] || slot_stop[s] || slot_abort[s])
          && !slot_in_flight[s] && !slot_failing[s] && !dmactl.slot_busy[s]
          && !(dispatch && (dispatch_jslot == JSLOT_W'(s)))
          && !(cpl_valid_q && (cpl_jslot_q == JSLOT_W'(s)));
    end
  end

  // Silent ends take the free port only when no record is accepted, and records
  // wait while the completion register is full.
  assign cpl_accept = cpl_valid_q && cpl.ready;
  assign end_pool = slot_ending & (cpl_accept ? '0 : (cpl_valid_q ? slot_abort & slot_silent : '1));
  assign end_masked = end_pool & ~((JOB_SLOTS'(1) << end_pointer) - 1'b1);
  assign end_any = |end_pool;
  assign end_jslot = (|end_masked) ? lowest_slot(end_masked) : lowest_slot(end_pool);
  assign end_silent = slot_abort[end_jslot] && slot_silent[end_jslot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
      cpl_jslot_q <= '0;
      cpl_rec_q <= '0;
      free_valid_q <= 1'b0;
      free_jslot_q <= '0;
      end_pointer <= '0;
    end else begin
      free_valid_q <= 1'b0;
      if (cpl_accept) begin
        cpl_valid_q  <= 1'b0;
        free_valid_q <= 1'b1;
        free_jslot_q <= cpl_jslot_q;
      end else if (end_any) begin
        end_pointer <= end_jslot + 1'b1;
        if (end_silent) begin
          free_valid_q <= 1'b1;
          free_jslot_q <= end_jslot;
        end else begin
          cpl_valid_q <= 1'b1;
          cpl_jslot_q <= end_jslot;
          cpl_rec_q <= '0;
          cpl_rec_q.job_id <= slot_job_id[end_jslot];
          if (slot_abort[end_jslot]) begin
            cpl_rec_q.status <= ST_ABORTED;
            cpl_rec_q.field  <= FLD_NONE;
          end else if (slot_stop[end_jslot]) begin
            cpl_rec_q.status <= slot_status[end_jslot];
            cpl_rec_q.field  <= slot_field[end_jslot];
            cpl_rec_q.layer  <= 8'(slot_err_layer[end_jslot]);
            cpl_rec_q.frame  <= 8'(slot_err_frame[end_jslot]);
          end else begin
            cpl_rec_q.status <= ST_OK;
            cpl_rec_q.field  <= FLD_NONE;
          end
        end
      end
    end
  end

  assign cpl.valid = cpl_valid_q;
  assign cpl.tenant = cpl_jslot_q[JSLOT_W-1:SLOT_W];
  assign cpl.rec = cpl_rec_q;
  assign job.free_valid = free_valid_q;
  assign job.free_tenant = free_jslot_q[JSLOT_W-1:SLOT_W];
  assign job.free_slot = free_jslot_q[SLOT_W-1:0];

endmodule
