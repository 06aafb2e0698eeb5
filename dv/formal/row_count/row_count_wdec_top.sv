// Decoder half of the row count proof: bnp_wdec alone, with free step commands, kills,
// DMA beats and the ready of both MAC arrays, asserting the group stream rules of each
// engine and that a step reported OK has handed over each engine's final group
module row_count_wdec_top
  import bnp_pkg::*;
  import bnp_wdec_pkg::*;
  import row_count_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  cmd_valid,
    input step_cmd_t             cmd,
    input logic                  kill_valid,
    input logic      [TAG_W-1:0] kill_tag,

    input logic                      wgt_req_ready,
    input logic                      wgt_beat_valid,
    input logic     [AXI_DATA_W-1:0] wgt_beat_data,
    input logic                      wgt_beat_last,
    input dma_err_e                  wgt_beat_err,
    input logic                      bias_req_ready,
    input logic                      bias_beat_valid,
    input logic                      bias_beat_last,
    input dma_err_e                  bias_beat_err,

    input logic [ENGINES-1:0] grp_ready
);

  // One reset in the first cycle, free resets after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  bnp_step_if step ();
  bnp_dma_rd_if wgt_rd ();
  bnp_dma_rd_if bias_rd ();
  bnp_wgrp_if grp[ENGINES] ();

  assign step.cmd_valid = cmd_valid;
  assign step.cmd = cmd;
  assign step.kill_valid = kill_valid;
  assign step.kill_tag = kill_tag;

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

  for (genvar e = 0; e < ENGINES; e++) begin : g_ready
    assign grp[e].ready = grp_ready[e];
  end

  bnp_wdec u_wdec (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (step),
      .wgt_rd (wgt_rd),
      .bias_rd(bias_rd),
      .grp    (grp)
  );

  // The MAC array's side of the scheduler rules is left out, which allows more
  row_count_env u_env (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (cmd_valid),
      .cmd       (cmd),
      .wdec_ready(step.cmd_ready),
      .mac_ready (step.cmd_ready),
      .wdec_done (step.done_valid),
      .wdec_tag  (step.done_tag),
      .mac_done  (step.done_valid),
      .mac_tag   (step.done_tag)
  );

  for (genvar e = 0; e < ENGINES; e++) begin : g_rules
    row_count_groups #(
        .ASSUME_RULES(1'b0),
        .ENGINE      (e)
    ) u_groups (
        .clk       (clk),
        .rst_n     (rst_n),
        .cmd_valid (cmd_valid),
        .cmd       (cmd),
        .kill_valid(kill_valid),
        .kill_tag  (kill_tag),
        .grp_valid (grp[e].valid),
        .grp_ready (grp[e].ready),
        .group     (grp[e].group)
    );
  end

  // Step reported OK only after each engine's final group
  always_comb begin
    if (rst_n && step.done_valid && (step.done_status == ST_OK)) begin
      a_done_final_0 : assert (g_rules[0].u_groups.final_taken[step.done_tag]);
      a_done_final_1 : assert (g_rules[1].u_groups.final_taken[step.done_tag]);
    end
  end

  // The checks are not vacuous: a step is reported OK, a projection row ends on each
  // engine, and a pair of groups goes to both engines in one cycle
  always_comb begin
    if (rst_n) begin
      c_done_ok : cover (step.done_valid && (step.done_status == ST_OK));
      c_proj_row_0 :
      cover (grp[0].valid && grp[0].ready && (grp[0].group.phase == PH_PROJ) && grp[0].group.eor);
      c_proj_row_1 :
      cover (grp[1].valid && grp[1].ready && (grp[1].group.phase == PH_PROJ) && grp[1].group.eor);
      c_split_pair : cover (u_wdec.queue_push[0][0] && u_wdec.queue_push[1][0]);
    end
  end

endmodule
