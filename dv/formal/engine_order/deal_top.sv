// Proof harness of the cell-record deal: the state manager's step queue with scheduler
// commands and kills, a free DMA read port and free cell-update ready
module engine_order_deal_top
  import bnp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Scheduler
    input logic                      cmd_valid,
    input logic [       TAG_W-1:0]   cmd_tag,
    input layer_type_e               cmd_ltype,
    input logic [       DIM_W-1:0]   cmd_cells,
    input logic [    TENANT_W-1:0]   cmd_tenant,
    input logic [      SLOT_W-1:0]   cmd_slot,
    input logic [  AXI_ADDR_W-1:0]   cmd_c_addr,
    input logic [     STREAMS-1:0]   cmd_zero_mask,
    input logic                      kill_valid,
    input logic [       TAG_W-1:0]   kill_tag,

    // State manager around the prefetch
    input logic    [1:0] finish_free,
    input logic    [1:0] idle_free,
    input logic    [1:0] error_free,
    input status_e [1:0] error_status,

    // DMA read port
    input logic                  req_ready,
    input logic                  beat_valid,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic                  beat_last,
    input dma_err_e              beat_err,

    // Cell updates
    input logic [ENGINES-1:0] cstate_ready
);

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [SLOT_W-1:0] job_slot;
    logic [DIM_W-1:0] cells;
    logic [AXI_ADDR_W-1:0] c_addr;
    logic [STREAMS-1:0] zero_mask;
  } record_cmd_t;

  logic first_cycle = 1'b1;

  bnp_step_if step ();
  bnp_dma_rd_if st_rd ();
  bnp_cstate_if cstate[ENGINES] ();

  record_cmd_t cmd_fields;
  record_cmd_t [1:0] slot_cmd;
  logic head;
  logic push;
  logic push_index;
  logic pop;
  logic [1:0] slot_valid;
  logic [1:0] slot_new;
  logic [1:0] slot_drop;
  logic [1:0][TAG_W-1:0] slot_tag;
  logic [1:0][TENANT_W-1:0] slot_tenant;
  logic [1:0][SLOT_W-1:0] slot_job_slot;
  logic [1:0][DIM_W-1:0] slot_cells;
  logic [1:0][AXI_ADDR_W-1:0] slot_c_addr;
  logic [1:0][STREAMS-1:0] slot_zero_mask;
  logic [1:0] kill_hit;
  logic [1:0] finish;
  logic [1:0] idle;
  logic [1:0] error_valid;
  logic read_err_valid;
  logic read_err_slot;
  dma_err_e read_err;
  logic [1:0] slot_dealt;
  logic [1:0] slot_read_idle;

  // Start from reset
  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Step queue, fed as the state manager feeds it
  always_comb begin
    step.cmd = '0;
    step.cmd.tag = cmd_tag;
    step.cmd.ltype = cmd_ltype;
    step.cmd.cells = cmd_cells;
  end

  assign step.cmd_valid = cmd_valid;
  assign step.kill_valid = kill_valid;
  assign step.kill_tag = kill_tag;
  assign cmd_fields = '{
      tenant: cmd_tenant,
      job_slot: cmd_slot,
      cells: (cmd_ltype == LT_FC) ? '0 : cmd_cells,
      c_addr: cmd_c_addr,
      zero_mask: cmd_zero_mask
  };

  // A read error fails its step, and a step leaves when nothing of it is left inside
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_new[s] = push && (push_index == 1'(s));
    assign slot_tenant[s] = slot_cmd[s].tenant;
    assign slot_job_slot[s] = slot_cmd[s].job_slot;
    assign slot_cells[s] = slot_cmd[s].cells;
    assign slot_c_addr[s] = slot_cmd[s].c_addr;
    assign slot_zero_mask[s] = slot_cmd[s].zero_mask;
    assign finish[s] = finish_free[s] && slot_read_idle[s]
        && (slot_dealt[s] || (slot_cells[s] == '0));
    assign idle[s] = idle_free[s] && slot_read_idle[s];
    assign error_valid[s] = error_free[s] || (read_err_valid && (read_err_slot == 1'(s)));
  end

  bnp_step_queue #(
      .payload_t(record_cmd_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .step(step),
      .cmd_payload(cmd_fields),
      .finish(finish),
      .idle(idle),
      .error_valid(error_valid),
      .error_status(error_status),
      .head(head),
      .push(push),
      .push_index(push_index),
      .pop(pop),
      .entry_valid(slot_valid),
      .entry_tag(slot_tag),
      .entry_payload(slot_cmd),
      .entry_drop(slot_drop),
      .kill_hit(kill_hit)
  );

  // DMA read port and cell updates
  assign st_rd.req_ready = req_ready;
  assign st_rd.beat_valid = beat_valid;
  assign st_rd.beat_data = beat_data;
  assign st_rd.beat_last = beat_last;
  assign st_rd.beat_err = beat_err;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign cstate[e].ready = cstate_ready[e];
  end

  bnp_state_prefetch #(
      .QUEUE(2)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .st_rd(st_rd),
      .cstate(cstate),
      .head(head),
      .slot_valid(slot_valid),
      .slot_new(slot_new),
      .slot_drop(slot_drop),
      .slot_tag(slot_tag),
      .slot_tenant(slot_tenant),
      .slot_job_slot(slot_job_slot),
      .slot_cells(slot_cells),
      .slot_c_addr(slot_c_addr),
      .slot_zero_mask(slot_zero_mask),
      .read_err_valid(read_err_valid),
      .read_err_slot(read_err_slot),
      .read_err(read_err),
      .slot_dealt(slot_dealt),
      .slot_read_idle(slot_read_idle)
  );

  // Scheduler: the unit ready, a tag of the queue never reused, and the cell count of a
  // descriptor that passed validation
  always @(*) begin
    if (rst_n && cmd_valid) begin
      assume (step.cmd_ready);
      assume (!(slot_valid[0] && (slot_tag[0] == cmd_tag)));
      assume (!(slot_valid[1] && (slot_tag[1] == cmd_tag)));
      assume ((cmd_cells != '0) && (32'(cmd_cells) <= MAX_COLS));
    end
  end

  // Inductive invariants of the queue: a finished step has nothing left to deal
  logic [1:0] slot_ok;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_ok[s] = !slot_valid[s] || ((32'(slot_cells[s]) <= MAX_COLS)
          && (!u_queue.finished[s] || ((slot_dealt[s] || (slot_cells[s] == '0))
          && (u_prefetch.buffer_holds[s] == '0)
          && !(u_prefetch.fetch_valid && (u_prefetch.fetch_owner == 1'(s))))));
    end
  end

  always @(*) begin
    if (rst_n) begin
      deal_queue_tags :
      assert (!(slot_valid[0] && slot_valid[1]) || (slot_tag[0] != slot_tag[1]));
      deal_queue_head : assert (slot_valid[head] || !slot_valid[!head]);
      deal_queue_slots : assert (&slot_ok);
    end
  end

endmodule
