// Formal top: bnp_wdec feeding bnp_mac, with free step commands, kills, DMA beats, operand
// buffer state and row acceptance, after one reset
module row_count_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  cmd_valid,
    input step_cmd_t             cmd,
    input logic                  kill_valid,
    input logic      [TAG_W-1:0] kill_tag,

    input logic                  wgt_req_ready,
    input logic                  wgt_beat_valid,
    input logic [AXI_DATA_W-1:0] wgt_beat_data,
    input logic                  wgt_beat_last,
    input dma_err_e              wgt_beat_err,
    input logic                  bias_req_ready,
    input logic                  bias_beat_valid,
    input logic                  bias_beat_last,
    input dma_err_e              bias_beat_err,

    input logic             gate_ready,
    input logic [TAG_W-1:0] gate_tag,
    input logic             gate_half,
    input logic             proj_ready,
    input logic [TAG_W-1:0] proj_tag,
    input logic             proj_half,
    input logic             row_ready
);

  // One reset in the first cycle, free resets after it
  logic started = 1'b0;
  logic live = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    live <= started && rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  bnp_step_if wdec_step ();
  bnp_step_if mac_step ();
  bnp_dma_rd_if wgt_rd ();
  bnp_dma_rd_if bias_rd ();
  bnp_wgrp_if grp ();
  bnp_opread_if rd ();
  bnp_row_if row ();

  // Both units take every command and every kill
  assign wdec_step.cmd_valid = cmd_valid;
  assign wdec_step.cmd = cmd;
  assign wdec_step.kill_valid = kill_valid;
  assign wdec_step.kill_tag = kill_tag;
  assign mac_step.cmd_valid = cmd_valid;
  assign mac_step.cmd = cmd;
  assign mac_step.kill_valid = kill_valid;
  assign mac_step.kill_tag = kill_tag;

  assign wgt_rd.req_ready = wgt_req_ready;
  assign wgt_rd.beat_valid = wgt_beat_valid;
  assign wgt_rd.beat_data = wgt_beat_data;
  assign wgt_rd.beat_last = wgt_beat_last;
  assign wgt_rd.beat_err = wgt_beat_err;
  assign bias_rd.req_ready = bias_req_ready;
  assign bias_rd.beat_valid = bias_beat_valid;
  assign bias_rd.beat_data = '0;
  assign bias_rd.beat_last = bias_beat_last;
  assign bias_rd.beat_err = bias_beat_err;

  assign rd.rd_data = '0;
  assign rd.gate_ready = gate_ready;
  assign rd.gate_tag = gate_tag;
  assign rd.gate_half = gate_half;
  assign rd.proj_ready = proj_ready;
  assign rd.proj_tag = proj_tag;
  assign rd.proj_half = proj_half;
  assign row.ready = row_ready;

  bnp_wdec u_wdec (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (wdec_step),
      .wgt_rd (wgt_rd),
      .bias_rd(bias_rd),
      .grp    (grp)
  );

  bnp_mac u_mac (
      .clk  (clk),
      .rst_n(rst_n),
      .step (mac_step),
      .grp  (grp),
      .rd   (rd),
      .row  (row)
  );

  // Scheduler rules for the step interface and the layer rules of a valid descriptor
  row_count_env u_env (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd        (cmd),
      .wdec_ready (wdec_step.cmd_ready),
      .mac_ready  (mac_step.cmd_ready),
      .wdec_done  (wdec_step.done_valid),
      .wdec_tag   (wdec_step.done_tag),
      .mac_done   (mac_step.done_valid),
      .mac_tag    (mac_step.done_tag)
  );

  row_count_check u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (cmd_valid),
      .cmd            (cmd),
      .grp_valid      (grp.valid),
      .grp_ready      (grp.ready),
      .group          (grp.group),
      .acc_valid      (u_mac.stage_valid[4]),
      .acc_tag        (u_mac.stage[4].tag),
      .acc_sor        (u_mac.stage[4].sor),
      .acc_eor        (u_mac.stage[4].eor),
      .acc_meta       (u_mac.stage[4].meta),
      .row_valid      (row.valid),
      .row_ready      (row.ready),
      .row_meta       (row.meta),
      .wdec_done      (wdec_step.done_valid),
      .wdec_done_tag  (wdec_step.done_tag),
      .wdec_status    (wdec_step.done_status),
      .mac_done       (mac_step.done_valid),
      .mac_done_tag   (mac_step.done_tag),
      .mac_status     (mac_step.done_status)
  );

  // Auxiliary invariants of the induction
  // Same sizes as in bnp_mac
  localparam int SKID_BY_SIZE = 4096 / (STREAMS * 2 * ACC_W);
  localparam int SKID_ROWS = (SKID_BY_SIZE < 1) ? 1 : ((SKID_BY_SIZE > 8) ? 8 : SKID_BY_SIZE);
  localparam int PIPE_STAGES = 5;

  logic [PIPE_STAGES-1:0][TAG_W-1:0] stage_tag;
  logic [PIPE_STAGES-1:0] stage_sor;
  logic [PIPE_STAGES-1:0] stage_eor;
  row_meta_t [PIPE_STAGES-1:0] stage_meta;
  row_meta_t [SKID_ROWS-1:0] skid_meta;

  for (genvar i = 0; i < PIPE_STAGES; i++) begin : g_stage
    assign stage_tag[i] = u_mac.stage[i].tag;
    assign stage_sor[i] = u_mac.stage[i].sor;
    assign stage_eor[i] = u_mac.stage[i].eor;
    assign stage_meta[i] = u_mac.stage[i].meta;
  end

  for (genvar k = 0; k < SKID_ROWS; k++) begin : g_skid
    assign skid_meta[k] = u_mac.skid_meta[k];
  end

  row_count_aux #(
      .SKID_ROWS  (SKID_ROWS),
      .PIPE_STAGES(PIPE_STAGES)
  ) u_aux (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (cmd_valid),
      .cmd_tag        (cmd.tag),
      .kill_valid     (kill_valid),
      .kill_tag       (kill_tag),
      .ltype          (u_check.ltype),
      .gate_groups    (u_check.gate_groups),
      .proj_groups    (u_check.proj_groups),
      .gate_rows      (u_check.gate_rows),
      .proj_rows      (u_check.proj_rows),
      .cells          (u_check.cells),
      .out_proj       (u_check.out_proj),
      .out_gate       (u_check.out_gate),
      .out_index      (u_check.out_index),
      .out_done       (u_check.out_done),
      .in_final       (u_check.in_final),
      .in_valid       (u_check.in_valid),
      .in_open        (u_check.in_open),
      .in_tag         (u_check.in_tag),
      .in_phase       (u_check.in_phase),
      .in_meta        (u_check.in_meta),
      .in_count       (u_check.in_count),
      .acc_open       (u_check.acc_open),
      .run_tag        (u_check.run_tag),
      .run_meta       (u_check.run_meta),
      .acc_count      (u_check.acc_count),
      .wdec_busy      (u_env.wdec_busy),
      .mac_busy       (u_env.mac_busy),
      .wdec_valid     (u_wdec.valid),
      .wdec_tag       (u_wdec.entry_tag),
      .wdec_entry     (u_wdec.entry),
      .wdec_drop      (u_wdec.drop),
      .wdec_finished  (u_wdec.u_queue.finished),
      .wdec_unpacked  (u_wdec.unpacked),
      .wdec_failed    (u_wdec.u_queue.failed),
      .wdec_status    (u_wdec.u_queue.status),
      .mac_failed     (u_mac.u_queue.failed),
      .wdec_killed    (u_wdec.u_queue.killed),
      .mac_killed     (u_mac.u_queue.killed),
      .un_state       (u_wdec.u_unpack.un_state),
      .un_index       (u_wdec.u_unpack.un_index),
      .un_matrix      (u_wdec.u_unpack.un_matrix),
      .un_kind        (u_wdec.u_unpack.un_kind),
      .un_final_matrix(u_wdec.u_unpack.un_final_matrix),
      .un_row         (u_wdec.u_unpack.un_row),
      .un_last_row    (u_wdec.u_unpack.un_last_row),
      .un_gate        (u_wdec.u_unpack.un_gate),
      .un_last_gate   (u_wdec.u_unpack.un_last_gate),
      .un_cell        (u_wdec.u_unpack.un_cell),
      .un_in_row      (u_wdec.u_unpack.un_in_row),
      .un_row_groups  (u_wdec.u_unpack.un_row_groups),
      .extract        (u_wdec.u_unpack.extract),
      .chk_free       (u_wdec.u_unpack.chk_free),
      .chk_valid      (u_wdec.u_unpack.chk_valid),
      .chk_group      (u_wdec.u_unpack.chk.group),
      .chk_index      (u_wdec.u_unpack.chk.index),
      .chk_final      (u_wdec.u_unpack.chk.final_group),
      .out_load       (u_wdec.u_unpack.out_load),
      .out_valid      (u_wdec.u_unpack.out_valid),
      .out_group      (u_wdec.u_unpack.out_group),
      .out_index_entry(u_wdec.u_unpack.out_index),
      .out_final      (u_wdec.u_unpack.out_final),
      .mac_valid      (u_mac.valid),
      .mac_tag        (u_mac.entry_tag),
      .mac_dead       (u_mac.dead),
      .mac_plstm      (u_mac.entry_plstm),
      .mac_finished   (u_mac.u_queue.finished),
      .mac_finish     (u_mac.finish),
      .grp_take       (grp.valid && grp.ready),
      .spare_valid    (u_mac.spare_valid),
      .spare          (u_mac.spare),
      .s0_valid       (u_mac.s0_valid),
      .s0_take        (u_mac.s0_take),
      .s0             (u_mac.s0),
      .stage_valid    (u_mac.stage_valid),
      .stage_tag      (stage_tag),
      .stage_sor      (stage_sor),
      .stage_eor      (stage_eor),
      .stage_meta     (stage_meta),
      .bias_valid     (u_mac.bias_valid),
      .bias_meta      (u_mac.bias_meta),
      .hold_valid     (u_mac.hold_valid),
      .hold_meta      (u_mac.hold.meta),
      .skid_valid     (u_mac.skid_valid),
      .skid_meta      (skid_meta),
      .skid_rd        (u_mac.skid_rd),
      .skid_wr        (u_mac.skid_wr),
      .skid_count     (u_mac.skid_count),
      .owed           (u_mac.owed)
  );

endmodule
