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

endmodule
