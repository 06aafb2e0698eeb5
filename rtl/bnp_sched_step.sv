// Step dispatch and step completion of the tenant scheduler.
// The current pick is read from the descriptor table and built into a staged
// step command ahead of time, so it goes out in the first cycle in which all nine
// units (three shared, three per row engine) have room and the tenant's rweight is
// still the one its finish tag was built with. Each done report sets a flop of its
// unit and tag, and a tag retires to the board from those flops once all nine units
// have reported. A failed step is killed in every unit.
module bnp_sched_step
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pick
    input logic                pick_valid,
    input logic [TENANT_W-1:0] pick_tenant,
    input logic [  SLOT_W-1:0] pick_slot,
    input logic [ LAYER_W-1:0] pick_layer,
    input logic [ FRAME_W-1:0] pick_frame,
    input logic [ VTIME_W-1:0] pick_start,

    // Restart after a slot was freed
    input logic flush,

    // Dispatch conditions as of this cycle
    input logic [JOB_SLOTS-1:0] slot_open,
    input logic [  TENANTS-1:0] tenant_ok,
    input logic [JOB_SLOTS-1:0] slot_kill,

    // Stream masks of a starting job
    input logic               mask_write,
    input logic [JSLOT_W-1:0] mask_jslot,
    input logic [STREAMS-1:0] mask_active,
    input logic [STREAMS-1:0] mask_reset,

    input logic [TENANTS-1:0][RWEIGHT_W-1:0] rweight,

    bnp_desc_if.reader desc,

    bnp_step_if.sched step_opbuf,
    bnp_step_if.sched step_wdec,
    bnp_step_if.sched step_state,
    bnp_step_if.sched step_mac  [ENGINES],
    bnp_step_if.sched step_act  [ENGINES],
    bnp_step_if.sched step_cell [ENGINES],

    // Dispatch
    output logic                    dispatch,
    output logic [    TENANT_W-1:0] dispatch_tenant,
    output logic [      SLOT_W-1:0] dispatch_slot,
    output logic [     JSLOT_W-1:0] dispatch_jslot,
    output logic [     LAYER_W-1:0] dispatch_layer,
    output logic [     FRAME_W-1:0] dispatch_frame,
    output logic [     VTIME_W-1:0] dispatch_start,
    output logic [     VTIME_W-1:0] dispatch_finish,
    output logic [STEP_BYTES_W-1:0] dispatch_bytes,
    output logic [    CHARGE_W-1:0] dispatch_charge,

    // Step retire
    output logic               retire_valid,
    output logic [JSLOT_W-1:0] retire_jslot,
    output logic [LAYER_W-1:0] retire_layer,
    output logic               retire_ok,

    // First failure of a step, once per tag
    output logic                  failure_valid,
    output logic    [JSLOT_W-1:0] failure_jslot,
    output status_e               failure_status,
    output logic    [LAYER_W-1:0] failure_layer,
    output logic    [FRAME_W-1:0] failure_frame,

    // Per slot
    output logic [JOB_SLOTS-1:0] slot_in_flight,
    output logic [JOB_SLOTS-1:0] slot_failing,

    // Tag state
    output logic [STEP_TAGS-1:0] tag_busy
);

  localparam int BUILD_STAGES = 6;
  localparam int HALF_W = VTIME_W / 2;
  localparam int ADDR_LOW_W = 32;
  localparam int OFFSET_PROD_W = FRAME_W + DIM_W;
  localparam int CHARGE_LOW_W = 16;
  localparam int PRODUCT_W = CHARGE_W + RWEIGHT_W;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0]   slot;
    logic [LAYER_W-1:0]  layer;
    logic [FRAME_W-1:0]  frame;
  } step_id_t;

  // Unit views
  logic [STEP_UNITS-1:0] cmd_ready;
  logic [STEP_UNITS-1:0] done_valid;
  logic [STEP_UNITS-1:0][TAG_W-1:0] done_tag;
  status_e done_status[STEP_UNITS];
  logic [STEP_UNITS-1:0] done_error;
  step_cmd_t cmd_out;
  logic kill_valid_q;
  logic [TAG_W-1:0] kill_tag_q;

  // Build pipeline
  step_id_t pick_id;
  logic [BUILD_STAGES-1:0] build_valid;
  step_id_t build_id[BUILD_STAGES];
  logic [VTIME_W-1:0] build_start[BUILD_STAGES];
  logic build_busy;
  logic issue;
  logic read_accept;
  // The last-layer flag is not needed, the board keeps the layer count
  /* verilator lint_off UNUSEDSIGNAL */
  layer_entry_t entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STREAMS-1:0] active_q;
  logic [STREAMS-1:0] reset_q;
  logic [STREAMS-1:0] mask_active_rd;
  logic [STREAMS-1:0] mask_reset_rd;
  logic [RWEIGHT_W-1:0] rweight_q;
  logic [OFFSET_PROD_W-1:0] x_cols_q;
  logic [OFFSET_PROD_W-1:0] out_cols_q;
  logic [CHARGE_LOW_W+RWEIGHT_W-1:0] product_low_q;
  logic [CHARGE_W-CHARGE_LOW_W+RWEIGHT_W-1:0] product_high_q;
  logic [ADDR_LOW_W:0] x_addr_low_q;
  logic [ADDR_LOW_W:0] out_addr_low_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [AXI_ADDR_W-1:0] x_addr_q;
  logic [AXI_ADDR_W-1:0] out_addr_q;
  logic [HALF_W:0] finish_low_q;

  // Staged command
  logic staged_valid;
  step_id_t staged_id;
  step_cmd_t staged_cmd;
  logic [VTIME_W-1:0] staged_start;
  logic [VTIME_W-1:0] staged_finish;
  logic [RWEIGHT_W-1:0] staged_rweight;
  logic [STEP_BYTES_W-1:0] staged_bytes;
  logic weight_current;
  logic restart;
  logic stage_load;

  // Tags
  logic [STEP_TAGS-1:0][JSLOT_W-1:0] tag_jslot;
  logic [STEP_TAGS-1:0][LAYER_W-1:0] tag_layer;
  logic [STEP_TAGS-1:0][FRAME_W-1:0] tag_frame;
  logic [STEP_TAGS-1:0][STEP_UNITS-1:0] tag_reported;
  logic [STEP_TAGS-1:0] tag_failed;
  logic [STEP_TAGS-1:0] tag_killed;
  logic [STEP_TAGS-1:0] tag_note;
  status_e tag_status[STEP_TAGS];
  logic [STEP_TAGS-1:0] tag_free;
  logic [STEP_TAGS-1:0] tag_done;
  logic [STEP_TAGS-1:0] tag_kill_due;
  logic [STEP_TAGS-1:0] tag_error_now;
  status_e tag_error_status[STEP_TAGS];
  logic [TAG_W-1:0] alloc_tag;
  logic [TAG_W-1:0] retire_tag;
  logic [TAG_W-1:0] note_tag;
  logic [TAG_W-1:0] kill_next;

  function automatic logic [TAG_W-1:0] lowest_tag(input logic [STEP_TAGS-1:0] mask);
    logic [TAG_W-1:0] index;
    index = '0;
    for (int k = STEP_TAGS - 1; k >= 0; k--) begin
      if (mask[k]) begin
        index = TAG_W'(k);
      end
    end
    return index;
  endfunction

  // Interface bundling
  assign cmd_ready[U_OPBUF] = step_opbuf.cmd_ready;
  assign cmd_ready[U_WDEC] = step_wdec.cmd_ready;
  assign cmd_ready[U_STATE] = step_state.cmd_ready;
  assign done_valid[U_OPBUF] = step_opbuf.done_valid;
  assign done_valid[U_WDEC] = step_wdec.done_valid;
  assign done_valid[U_STATE] = step_state.done_valid;
  assign done_tag[U_OPBUF] = step_opbuf.done_tag;
  assign done_tag[U_WDEC] = step_wdec.done_tag;
  assign done_tag[U_STATE] = step_state.done_tag;
  assign done_status[U_OPBUF] = step_opbuf.done_status;
  assign done_status[U_WDEC] = step_wdec.done_status;
  assign done_status[U_STATE] = step_state.done_status;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    localparam int UNIT_MAC = int'(U_MAC) + ENGINE_UNITS * e;
    localparam int UNIT_ACT = int'(U_ACT) + ENGINE_UNITS * e;
    localparam int UNIT_CELL = int'(U_CELL) + ENGINE_UNITS * e;

    assign cmd_ready[UNIT_MAC] = step_mac[e].cmd_ready;
    assign cmd_ready[UNIT_ACT] = step_act[e].cmd_ready;
    assign cmd_ready[UNIT_CELL] = step_cell[e].cmd_ready;
    assign done_valid[UNIT_MAC] = step_mac[e].done_valid;
    assign done_valid[UNIT_ACT] = step_act[e].done_valid;
    assign done_valid[UNIT_CELL] = step_cell[e].done_valid;
    assign done_tag[UNIT_MAC] = step_mac[e].done_tag;
    assign done_tag[UNIT_ACT] = step_act[e].done_tag;
    assign done_tag[UNIT_CELL] = step_cell[e].done_tag;
    assign done_status[UNIT_MAC] = step_mac[e].done_status;
    assign done_status[UNIT_ACT] = step_act[e].done_status;
    assign done_status[UNIT_CELL] = step_cell[e].done_status;

    assign step_mac[e].cmd_valid = dispatch;
    assign step_act[e].cmd_valid = dispatch;
    assign step_cell[e].cmd_valid = dispatch;
    assign step_mac[e].cmd = cmd_out;
    assign step_act[e].cmd = cmd_out;
    assign step_cell[e].cmd = cmd_out;
    assign step_mac[e].kill_valid = kill_valid_q;
    assign step_act[e].kill_valid = kill_valid_q;
    assign step_cell[e].kill_valid = kill_valid_q;
    assign step_mac[e].kill_tag = kill_tag_q;
    assign step_act[e].kill_tag = kill_tag_q;
    assign step_cell[e].kill_tag = kill_tag_q;
  end

  always_comb begin
    for (int u = 0; u < STEP_UNITS; u++) begin
      done_error[u] = done_status[u] != ST_OK;
    end
  end

  always_comb begin
    cmd_out = staged_cmd;
    cmd_out.tag = alloc_tag;
  end

  assign step_opbuf.cmd_valid = dispatch;
  assign step_wdec.cmd_valid = dispatch;
  assign step_state.cmd_valid = dispatch;
  assign step_opbuf.cmd = cmd_out;
  assign step_wdec.cmd = cmd_out;
  assign step_state.cmd = cmd_out;
  assign step_opbuf.kill_valid = kill_valid_q;
  assign step_wdec.kill_valid = kill_valid_q;
  assign step_state.kill_valid = kill_valid_q;
  assign step_opbuf.kill_tag = kill_tag_q;
  assign step_wdec.kill_tag = kill_tag_q;
  assign step_state.kill_tag = kill_tag_q;

  // Build request
  assign pick_id = '{
          tenant: pick_tenant,
          slot: pick_slot,
          layer: pick_layer,
          frame: pick_frame
      };
  assign restart = flush || dispatch;
  assign build_busy = |build_valid;
  assign issue = pick_valid && !restart && !build_busy
      && !(staged_valid && weight_current && (staged_id == pick_id));
  assign read_accept = build_valid[0] && desc.rd_ready;
  assign desc.rd_valid = build_valid[0];
  assign desc.rd_slot = job_slot(build_id[0].tenant, build_id[0].slot);
  assign desc.rd_layer = build_id[0].layer;

  // One build at a time. A build whose step is no longer the pick is dropped,
  // which frees the pipeline for the new pick on the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_valid <= '0;
    end else begin
      logic [BUILD_STAGES-1:0] keep;
      for (int i = 0; i < BUILD_STAGES; i++) begin
        keep[i] = build_valid[i] && !restart && pick_valid && (build_id[i] == pick_id);
      end
      build_valid[0] <= issue || (keep[0] && !read_accept);
      build_valid[1] <= keep[0] && read_accept;
      build_valid[2] <= keep[1] && desc.rd_data_valid;
      for (int i = 3; i < BUILD_STAGES; i++) begin
        build_valid[i] <= keep[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      build_id[0] <= pick_id;
      build_start[0] <= pick_start;
    end
    for (int i = 1; i < BUILD_STAGES; i++) begin
      build_id[i] <= build_id[i-1];
      build_start[i] <= build_start[i-1];
    end
  end

  // Stream masks, read with the descriptor table
  bnp_ram_1r1w #(
      .WIDTH(2 * STREAMS),
      .DEPTH(JOB_SLOTS)
  ) u_masks (
      .clk  (clk),
      .we   (mask_write),
      .waddr(mask_jslot),
      .wdata({mask_reset, mask_active}),
      .re   (read_accept),
      .raddr(desc.rd_slot),
      .rdata({mask_reset_rd, mask_active_rd})
  );

  // Stage 1 has the table entry, then multiplies, low adds and high adds
  always_ff @(posedge clk) begin
    if (build_valid[1] && desc.rd_data_valid) begin
      entry_q   <= desc.rd_data;
      active_q  <= mask_active_rd;
      reset_q   <= mask_reset_rd;
      rweight_q <= rweight[build_id[1].tenant];
    end
    if (build_valid[2]) begin
      x_cols_q <= OFFSET_PROD_W'(build_id[2].frame) * OFFSET_PROD_W'(entry_q.in_width);
      out_cols_q <= OFFSET_PROD_W'(build_id[2].frame) * OFFSET_PROD_W'(entry_q.out_width);
      product_low_q <= entry_q.charge[CHARGE_LOW_W-1:0] * rweight_q;
      product_high_q <= entry_q.charge[CHARGE_W-1:CHARGE_LOW_W] * rweight_q;
    end
    if (build_valid[3]) begin
      x_addr_low_q <= {1'b0, entry_q.x_base[ADDR_LOW_W-1:0]}
          + (ADDR_LOW_W + 1)'({x_cols_q, BEAT_SHIFT'(0)});
      out_addr_low_q <= {1'b0, entry_q.out_base[ADDR_LOW_W-1:0]}
          + (ADDR_LOW_W + 1)'({out_cols_q, BEAT_SHIFT'(0)});
      product_q <= PRODUCT_W'(product_low_q) + (PRODUCT_W'(product_high_q) << CHARGE_LOW_W);
    end
    if (build_valid[4]) begin
      x_addr_q <= {
        entry_q.x_base[AXI_ADDR_W-1:ADDR_LOW_W] + x_addr_low_q[ADDR_LOW_W],
        x_addr_low_q[ADDR_LOW_W-1:0]
      };
      out_addr_q <= {
        entry_q.out_base[AXI_ADDR_W-1:ADDR_LOW_W] + out_addr_low_q[ADDR_LOW_W],
        out_addr_low_q[ADDR_LOW_W-1:0]
      };
      finish_low_q <= {1'b0, build_start[4][HALF_W-1:0]} + {1'b0, product_q[HALF_W-1:0]};
    end
  end

  // Staged command. The finish tag was built with the rweight of the build, so a
  // WEIGHT write to the tenant while the command waits drops it and the pick is
  // built again with the new value. Comparing the rweight keeps the multiply out of
  // the dispatch cycle.
  assign stage_load = build_valid[BUILD_STAGES-1] && !restart && pick_valid
      && (build_id[BUILD_STAGES-1] == pick_id);
  assign weight_current = rweight[staged_id.tenant] == staged_rweight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else if (restart) begin
      staged_valid <= 1'b0;
    end else if (stage_load) begin
      staged_valid <= 1'b1;
    end else if (!weight_current) begin
      staged_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      staged_id <= build_id[BUILD_STAGES-1];
      staged_start <= build_start[BUILD_STAGES-1];
      staged_finish <= {
        build_start[BUILD_STAGES-1][VTIME_W-1:HALF_W]
            + HALF_W'(product_q >> HALF_W) + HALF_W'(finish_low_q[HALF_W]),
        finish_low_q[HALF_W-1:0]
      };
      staged_rweight <= rweight_q;
      staged_bytes <= entry_q.step_bytes;
      staged_cmd.tag <= '0;
      staged_cmd.tenant <= build_id[BUILD_STAGES-1].tenant;
      staged_cmd.slot <= build_id[BUILD_STAGES-1].slot;
      staged_cmd.layer <= build_id[BUILD_STAGES-1].layer;
      staged_cmd.frame <= build_id[BUILD_STAGES-1].frame;
      staged_cmd.ltype <= entry_q.ltype;
      staged_cmd.gate_fmt <= entry_q.gate_fmt;
      staged_cmd.proj_fmt <= entry_q.proj_fmt;
      staged_cmd.fc_act <= entry_q.fc_act;
      staged_cmd.in_width <= entry_q.in_width;
      staged_cmd.rec_width <= entry_q.rec_width;
      staged_cmd.cells <= entry_q.cells;
      staged_cmd.proj <= entry_q.proj;
      staged_cmd.gate_rows <= entry_q.gate_rows;
      staged_cmd.k_x <= entry_q.k_x;
      staged_cmd.k_h <= entry_q.k_h;
      staged_cmd.k_p <= entry_q.k_p;
      staged_cmd.gate_wptr <= entry_q.gate_wptr;
      staged_cmd.gate_bptr <= entry_q.gate_bptr;
      staged_cmd.proj_wptr <= entry_q.proj_wptr;
      staged_cmd.proj_bptr <= entry_q.proj_bptr;
      staged_cmd.x_addr <= x_addr_q;
      staged_cmd.h_addr <= entry_q.h_base;
      staged_cmd.c_addr <= entry_q.c_base;
      staged_cmd.out_addr <= out_addr_q;
      staged_cmd.gate_rq <= entry_q.gate_rq;
      staged_cmd.proj_rq <= entry_q.proj_rq;
      staged_cmd.out_rq <= entry_q.out_rq;
      staged_cmd.active_mask <= active_q;
      staged_cmd.zero_mask <= (build_id[BUILD_STAGES-1].frame == '0) ? reset_q : '0;
      staged_cmd.charge <= entry_q.charge;
    end
  end

  // Dispatch
  assign tag_free = ~tag_busy & ~tag_note;
  assign alloc_tag = lowest_tag(tag_free);
  assign dispatch = staged_valid && weight_current && pick_valid && (staged_id == pick_id)
      && slot_open[job_slot(
      staged_id.tenant, staged_id.slot
  )] && tenant_ok[staged_id.tenant] && (&cmd_ready) && (|tag_free);
  assign dispatch_tenant = staged_id.tenant;
  assign dispatch_slot = staged_id.slot;
  assign dispatch_jslot = job_slot(staged_id.tenant, staged_id.slot);
  assign dispatch_layer = staged_id.layer;
  assign dispatch_frame = staged_id.frame;
  assign dispatch_start = staged_start;
  assign dispatch_finish = staged_finish;
  assign dispatch_bytes = staged_bytes;
  assign dispatch_charge = staged_cmd.charge;

  // Reports arriving for each tag. The lowest unit wins when two report different
  // errors for one tag in the same cycle.
  always_comb begin
    for (int k = 0; k < STEP_TAGS; k++) begin
      tag_error_now[k] = 1'b0;
      tag_error_status[k] = ST_OK;
      for (int u = STEP_UNITS - 1; u >= 0; u--) begin
        if (done_valid[u] && (done_tag[u] == TAG_W'(k)) && done_error[u]) begin
          tag_error_now[k] = 1'b1;
          tag_error_status[k] = done_status[u];
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < STEP_TAGS; k++) begin
      tag_done[k] = tag_busy[k] && (&tag_reported[k]);
      tag_kill_due[k] = tag_busy[k] && !tag_killed[k] && !(&tag_reported[k])
          && (tag_failed[k] || slot_kill[tag_jslot[k]]);
    end
  end

  assign retire_tag = lowest_tag(tag_done);
  assign retire_valid = |tag_done;
  assign retire_jslot = tag_jslot[retire_tag];
  assign retire_layer = tag_layer[retire_tag];
  assign retire_ok = !tag_failed[retire_tag];

  assign note_tag = lowest_tag(tag_note);
  assign failure_valid = |tag_note;
  assign failure_jslot = tag_jslot[note_tag];
  assign failure_status = tag_status[note_tag];
  assign failure_layer = tag_layer[note_tag];
  assign failure_frame = tag_frame[note_tag];

  assign kill_next = lowest_tag(tag_kill_due);

  // Tag table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      tag_reported <= '0;
      tag_failed <= '0;
      tag_killed <= '0;
      tag_note <= '0;
      tag_jslot <= '0;
      tag_layer <= '0;
      tag_frame <= '0;
      for (int k = 0; k < STEP_TAGS; k++) begin
        tag_status[k] <= ST_OK;
      end
      kill_valid_q <= 1'b0;
      kill_tag_q   <= '0;
    end else begin
      for (int k = 0; k < STEP_TAGS; k++) begin
        if (dispatch && (alloc_tag == TAG_W'(k))) begin
          tag_busy[k] <= 1'b1;
          tag_jslot[k] <= dispatch_jslot;
          tag_layer[k] <= dispatch_layer;
          tag_frame[k] <= dispatch_frame;
          tag_reported[k] <= '0;
          tag_failed[k] <= 1'b0;
          tag_killed[k] <= 1'b0;
          tag_status[k] <= ST_OK;
        end else if (tag_busy[k]) begin
          for (int u = 0; u < STEP_UNITS; u++) begin
            if (done_valid[u] && (done_tag[u] == TAG_W'(k))) begin
              tag_reported[k][u] <= 1'b1;
            end
          end
          if (tag_error_now[k] && !tag_failed[k]) begin
            tag_failed[k] <= 1'b1;
            tag_note[k]   <= 1'b1;
            tag_status[k] <= tag_error_status[k];
          end
          if (retire_valid && (retire_tag == TAG_W'(k))) begin
            tag_busy[k] <= 1'b0;
          end
        end
        if (failure_valid && (note_tag == TAG_W'(k))) begin
          tag_note[k] <= 1'b0;
        end
        if (|tag_kill_due && (kill_next == TAG_W'(k))) begin
          tag_killed[k] <= 1'b1;
        end
      end
      kill_valid_q <= |tag_kill_due;
      kill_tag_q   <= kill_next;
    end
  end

  // Slot view of the tags
  always_comb begin
    slot_in_flight = '0;
    slot_failing   = '0;
    for (int k = 0; k < STEP_TAGS; k++) begin
      if (tag_busy[k]) begin
        slot_in_flight[tag_jslot[k]] = 1'b1;
      end
      if ((tag_busy[k] || tag_note[k]) && tag_failed[k]) begin
        slot_failing[tag_jslot[k]] = 1'b1;
      end
    end
  end

endmodule
