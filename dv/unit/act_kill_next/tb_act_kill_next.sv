// Kill of a step whose last row has just left the hold register, in the cycle in which
// the next step's first row issues its first chunk. Both steps are FC rows with unit
// requantization, so every expected value is the row sum saturated to INT8.
module tb_act_kill_next;
  import bnp_pkg::*;

  localparam int WATCHDOG = 2_000;
  localparam logic [TAG_W-1:0] TAG_KILLED = TAG_W'(1);
  localparam logic [TAG_W-1:0] TAG_LIVE = TAG_W'(2);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  bnp_step_if step ();
  bnp_row_if row ();
  bnp_gate_if gate ();

  bnp_act u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .row(row),
      .gate(gate)
  );

  int cycles = 0;
  int errors = 0;
  int kill_cycle = -1;
  int live_chunks[$];
  int killed_late = 0;
  logic [TAG_W-1:0] done_tags[$];
  status_e done_status[$];
  logic [STREAMS-1:0][ACC_W-1:0] live_sums;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycles, message);
  endfunction

  function automatic logic [ACT_OUT_W-1:0] sat8(logic signed [ACC_W-1:0] value);
    if (value > 127) return ACT_OUT_W'(127);
    if (value < -128) return ACT_OUT_W'(-128);
    return ACT_OUT_W'(value);
  endfunction

  // Monitors of the cycle that ends at this edge
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "FAIL act_kill_next: watchdog");
    if (rst_n && gate.valid && gate.ready) begin
      if (gate.meta.tag == TAG_LIVE) begin
        live_chunks.push_back(int'(gate.chunk));
        for (int lane = 0; lane < ACT_LANES; lane++) begin
          automatic int stream = int'(gate.chunk) * ACT_LANES + lane;
          if (gate.value[lane] !== sat8(live_sums[stream])) begin
            fail($sformatf("chunk %0d lane %0d: got %0d, expected %0d", gate.chunk, lane,
                           $signed(gate.value[lane]), $signed(sat8(live_sums[stream]))));
          end
        end
      end else if (gate.meta.tag == TAG_KILLED && kill_cycle >= 0 && cycles > kill_cycle) begin
        killed_late++;
      end
    end
    if (rst_n && step.done_valid) begin
      done_tags.push_back(step.done_tag);
      done_status.push_back(step.done_status);
    end
  end

  task automatic send_command(input logic [TAG_W-1:0] tag);
    step_cmd_t cmd;
    cmd = '0;
    cmd.tag = tag;
    cmd.ltype = LT_FC;
    cmd.cells = DIM_W'(1);
    cmd.fc_act = FA_NONE;
    cmd.gate_rq[0].mult = MULT_W'(1);
    while (!step.cmd_ready) @(posedge clk);
    step.cmd <= cmd;
    step.cmd_valid <= 1'b1;
    @(posedge clk);
    if (!step.cmd_ready) fail("command sent without room");
    step.cmd_valid <= 1'b0;
  endtask

  task automatic show_row(input logic [TAG_W-1:0] tag, input int offset, input int slope);
    row_meta_t meta;
    meta = '0;
    meta.tag = tag;
    meta.kind = RK_FC;
    meta.last = 1'b1;
    row.meta <= meta;
    for (int stream = 0; stream < STREAMS; stream++) begin
      row.acc_x[stream] <= ACC_W'(offset + slope * stream);
      row.acc_h[stream] <= ACC_W'(3 * stream);
    end
    row.valid <= 1'b1;
  endtask

  initial begin
    step.cmd_valid = 1'b0;
    step.cmd = '0;
    step.kill_valid = 1'b0;
    step.kill_tag = '0;
    row.valid = 1'b0;
    row.meta = '0;
    row.acc_x = '0;
    row.acc_h = '0;
    gate.ready = 1'b1;
    $display("ACT_LANES %0d, ACT_CHUNKS %0d", ACT_LANES, ACT_CHUNKS);
    if (ACT_CHUNKS < 2) $fatal(1, "FAIL act_kill_next: needs rows of two or more chunks");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    send_command(TAG_KILLED);
    send_command(TAG_LIVE);

    // The first row stays until taken
    show_row(TAG_KILLED, -30, 1);
    do @(posedge clk); while (!(row.valid && row.ready));

    // The next step's row follows at once, and the first step is killed in that cycle
    for (int stream = 0; stream < STREAMS; stream++) live_sums[stream] = ACC_W'(50 - stream);
    show_row(TAG_LIVE, 50, -1);
    step.kill_valid <= 1'b1;
    step.kill_tag <= TAG_KILLED;
    kill_cycle = cycles + 1;
    @(posedge clk);
    step.kill_valid <= 1'b0;
    while (!(row.valid && row.ready)) @(posedge clk);
    row.valid <= 1'b0;

    repeat (80) @(posedge clk);

    // Every chunk of the live row exactly once, in order
    if (live_chunks.size() != ACT_CHUNKS) begin
      fail($sformatf("%0d chunks of the live row left the unit, expected %0d", live_chunks.size(),
                     ACT_CHUNKS));
    end
    foreach (live_chunks[index]) begin
      if (live_chunks[index] != index) begin
        fail($sformatf("chunk %0d of the live row left in place %0d", live_chunks[index], index));
      end
    end
    if (killed_late != 0) begin
      fail($sformatf("%0d chunks of the killed step left after its kill", killed_late));
    end
    if (done_tags.size() != 2) begin
      fail($sformatf("%0d done reports, expected 2", done_tags.size()));
    end else begin
      if (done_tags[0] != TAG_KILLED || done_status[0] != ST_ABORTED) begin
        fail("killed step not reported aborted first");
      end
      if (done_tags[1] != TAG_LIVE || done_status[1] != ST_OK) fail("live step not reported OK");
    end
    if (errors != 0) $fatal(1, "FAIL act_kill_next: %0d errors", errors);
    $display("PASS act_kill_next");
    $finish;
  end

endmodule
