// Test-plan cover points of the top-level bench, instantiated once in tb_top
module bnp_top_cov;
  import bnp_pkg::*;

  // Phase of a step, seen on the step-command, weight-read and done interfaces
  typedef enum logic [1:0] {
    STEP_IDLE = 2'd0,
    STEP_DISPATCHED = 2'd1,
    STEP_WEIGHTS = 2'd2,
    STEP_WRITEBACK = 2'd3
  } step_phase_e;

  // Fault and reset kinds
  localparam int FAULT_READ = 0;
  localparam int FAULT_WRITE = 1;
  localparam int FAULT_WINDOW = 2;
  localparam int FAULT_ROW = 3;
  localparam int FAULT_DESC = 4;

  typedef enum logic [2:0] {
    RESET_BLOCK = 3'd0,
    RESET_BOTH = 3'd1,
    RESET_MEMORY = 3'd2,
    RESET_TENANT = 3'd3,
    RESET_ABORT = 3'd4
  } reset_kind_e;

  // Stall channels
  typedef enum logic [4:0] {
    BP_AXI_AR = 5'd0,
    BP_AXI_AW = 5'd1,
    BP_AXI_W = 5'd2,
    BP_AXI_R = 5'd3,
    BP_AXI_B = 5'd4,
    BP_LITE_AW = 5'd5,
    BP_LITE_W = 5'd6,
    BP_LITE_AR = 5'd7,
    BP_LITE_B = 5'd8,
    BP_LITE_R = 5'd9,
    BP_DESC_RD = 5'd10,
    BP_WEIGHT_RD = 5'd11,
    BP_BIAS_RD = 5'd12,
    BP_OPERAND_RD = 5'd13,
    BP_STATE_RD = 5'd14,
    BP_STATE_WR_REQ = 5'd15,
    BP_STATE_WR_DATA = 5'd16,
    BP_CPL_WR_REQ = 5'd17,
    BP_CPL_WR_DATA = 5'd18
  } stall_e;
  localparam int STALL_CHANNELS = 19;

  typedef enum logic [2:0] {
    CMD_DRAIN = 3'd0,
    CMD_UNDRAIN = 3'd1,
    CMD_ABORT = 3'd2,
    CMD_UNABORT = 3'd3,
    CMD_RESET = 3'd4,
    CMD_ENABLE = 3'd5,
    CMD_DISABLE = 3'd6
  } command_e;

  localparam int K_ONE_GROUP = 0;
  localparam int K_MIDDLE = 1;
  localparam int K_DENSE = 2;

  localparam int MASK_ONE = 0;
  localparam int MASK_ALL = 1;
  localparam int MASK_MIXED = 2;

  localparam int PROJ_NONE = 0;
  localparam int PROJ_INT8 = 1;
  localparam int PROJ_INT4 = 2;

  // Sampled values
  layer_type_e layer_type;
  wfmt_e gate_format;
  int proj_format;
  int k_class;
  int frames;
  int mask_class;
  status_e status;
  field_e field;
  int fault;
  reset_kind_e reset_kind;
  step_phase_e reset_phase;
  stall_e stall;
  command_e command;

  covergroup cg_layer;
    cp_type: coverpoint layer_type {
      bins lstm = {LT_LSTM};
      bins plstm = {LT_PLSTM};
      bins gru = {LT_GRU};
      bins fc = {LT_FC};
    }
    cp_format: coverpoint gate_format {
      bins int8 = {WF_INT8};
      bins int4 = {WF_INT4};
    }
    x_type_format: cross cp_type, cp_format;
    cp_proj_format: coverpoint proj_format {
      bins int8 = {PROJ_INT8};
      bins int4 = {PROJ_INT4};
    }
    cp_k: coverpoint k_class {
      bins one_group = {K_ONE_GROUP};
      bins middle = {K_MIDDLE};
      bins dense = {K_DENSE};
    }
  endgroup

  covergroup cg_job;
    cp_frames: coverpoint frames {
      bins one = {1};
      bins middle = {[2 : MAX_FRAMES - 1]};
      bins max_frames = {MAX_FRAMES};
    }
    cp_mask: coverpoint mask_class {
      bins one_stream = {MASK_ONE};
      bins all_streams = {MASK_ALL};
      bins mixed = {MASK_MIXED};
    }
  endgroup

  covergroup cg_completion;
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins desc = {ST_DESC};
      bins window = {ST_WINDOW};
      bins bus = {ST_BUS};
      bins format = {ST_FORMAT};
      bins aborted = {ST_ABORTED};
    }
    cp_field: coverpoint field {
      bins no_field = {FLD_NONE};
      bins frames = {FLD_FRAMES};
      bins active_mask = {FLD_ACTIVE};
      bins model_ptr = {FLD_MODEL_PTR};
      bins input_ptr = {FLD_INPUT_PTR};
      bins output_ptr = {FLD_OUTPUT_PTR};
      bins state_ptr = {FLD_STATE_PTR};
      bins scratch_ptr = {FLD_SCRATCH_PTR};
      bins reset_mask = {FLD_RESET_MASK};
      bins magic = {FLD_MAGIC};
      bins layers = {FLD_LAYERS};
      bins type_reserved = {FLD_TYPE};
      bins in_width = {FLD_IN_WIDTH};
      bins cells = {FLD_CELLS};
      bins proj = {FLD_PROJ};
      bins k_x = {FLD_KX};
      bins k_h = {FLD_KH};
      bins k_p = {FLD_KP};
      bins chain = {FLD_CHAIN};
      bins gate_wptr = {FLD_GATE_WPTR};
      bins gate_bptr = {FLD_GATE_BPTR};
      bins proj_wptr = {FLD_PROJ_WPTR};
      bins proj_bptr = {FLD_PROJ_BPTR};
      bins shift = {FLD_SHIFT};
    }
  endgroup

  // A row fault is found while its own weights stream, so it has no idle or dispatched bin
  covergroup cg_fault;
    cp_fault: coverpoint fault {
      bins read_error_idle = {FAULT_READ * 4 + STEP_IDLE};
      bins read_error_dispatched = {FAULT_READ * 4 + STEP_DISPATCHED};
      bins read_error_weights = {FAULT_READ * 4 + STEP_WEIGHTS};
      bins read_error_writeback = {FAULT_READ * 4 + STEP_WRITEBACK};
      bins write_error_idle = {FAULT_WRITE * 4 + STEP_IDLE};
      bins write_error_dispatched = {FAULT_WRITE * 4 + STEP_DISPATCHED};
      bins write_error_weights = {FAULT_WRITE * 4 + STEP_WEIGHTS};
      bins write_error_writeback = {FAULT_WRITE * 4 + STEP_WRITEBACK};
      bins denial_idle = {FAULT_WINDOW * 4 + STEP_IDLE};
      bins denial_dispatched = {FAULT_WINDOW * 4 + STEP_DISPATCHED};
      bins denial_weights = {FAULT_WINDOW * 4 + STEP_WEIGHTS};
      bins denial_writeback = {FAULT_WINDOW * 4 + STEP_WRITEBACK};
      bins row_fault_weights = {FAULT_ROW * 4 + STEP_WEIGHTS};
      bins row_fault_writeback = {FAULT_ROW * 4 + STEP_WRITEBACK};
      bins desc_field_idle = {FAULT_DESC * 4 + STEP_IDLE};
      bins desc_field_dispatched = {FAULT_DESC * 4 + STEP_DISPATCHED};
      bins desc_field_weights = {FAULT_DESC * 4 + STEP_WEIGHTS};
      bins desc_field_writeback = {FAULT_DESC * 4 + STEP_WRITEBACK};
    }
  endgroup

  covergroup cg_reset;
    cp_kind: coverpoint reset_kind {
      bins block = {RESET_BLOCK};
      bins both = {RESET_BOTH};
      bins memory = {RESET_MEMORY};
      bins tenant = {RESET_TENANT};
      bins abort = {RESET_ABORT};
    }
    cp_phase: coverpoint reset_phase {
      bins idle = {STEP_IDLE};
      bins dispatched = {STEP_DISPATCHED};
      bins weights = {STEP_WEIGHTS};
      bins writeback = {STEP_WRITEBACK};
    }
    x_kind_phase: cross cp_kind, cp_phase;
  endgroup

  covergroup cg_backpressure;
    cp_stall: coverpoint stall {
      bins axi_ar_ready = {BP_AXI_AR};
      bins axi_aw_ready = {BP_AXI_AW};
      bins axi_w_ready = {BP_AXI_W};
      bins axi_r_gap = {BP_AXI_R};
      bins axi_b_gap = {BP_AXI_B};
      bins lite_aw_ready = {BP_LITE_AW};
      bins lite_w_ready = {BP_LITE_W};
      bins lite_ar_ready = {BP_LITE_AR};
      bins lite_b_ready = {BP_LITE_B};
      bins lite_r_ready = {BP_LITE_R};
      bins desc_rd_req = {BP_DESC_RD};
      bins weight_rd_req = {BP_WEIGHT_RD};
      bins bias_rd_req = {BP_BIAS_RD};
      bins operand_rd_req = {BP_OPERAND_RD};
      bins state_rd_req = {BP_STATE_RD};
      bins state_wr_req = {BP_STATE_WR_REQ};
      bins state_wr_data = {BP_STATE_WR_DATA};
      bins cpl_wr_req = {BP_CPL_WR_REQ};
      bins cpl_wr_data = {BP_CPL_WR_DATA};
    }
  endgroup

  covergroup cg_tenant_command;
    cp_command: coverpoint command {
      bins drain = {CMD_DRAIN};
      bins drain_release = {CMD_UNDRAIN};
      bins abort = {CMD_ABORT};
      bins abort_release = {CMD_UNABORT};
      bins reset = {CMD_RESET};
      bins tenant_enable = {CMD_ENABLE};
      bins tenant_disable = {CMD_DISABLE};
    }
  endgroup

  // How a step's units fall on the two engines, and which engine waits at the merge
  localparam int UNITS_NONE = 0;
  localparam int UNITS_ONE = 1;
  localparam int UNITS_ODD = 2;
  localparam int UNITS_EVEN = 3;

  int gate_units_class;
  int proj_units_class;
  int waiting_engine;

  covergroup cg_engines;
    cp_gate_units: coverpoint gate_units_class {
      bins one = {UNITS_ONE};
      bins odd = {UNITS_ODD};
      bins even = {UNITS_EVEN};
    }
    cp_proj_units: coverpoint proj_units_class {
      bins none = {UNITS_NONE};
      bins one = {UNITS_ONE};
      bins odd = {UNITS_ODD};
      bins even = {UNITS_EVEN};
    }
  endgroup

  covergroup cg_merge_wait;
    cp_engine: coverpoint waiting_engine {
      bins engine_0 = {0};
      bins engine_1 = {1};
    }
  endgroup

  function automatic int units_class(int units);
    if (units == 0) return UNITS_NONE;
    if (units == 1) return UNITS_ONE;
    return units % 2 != 0 ? UNITS_ODD : UNITS_EVEN;
  endfunction

  cg_layer layer_cov = new;
  cg_engines engines_cov = new;
  cg_merge_wait merge_wait_cov = new;
  cg_job job_cov = new;
  cg_completion completion_cov = new;
  cg_fault fault_cov = new;
  cg_reset reset_cov = new;
  cg_backpressure backpressure_cov = new;
  cg_tenant_command command_cov = new;

  // Done reports of every unit, the engine units of engine e at U_MAC + ENGINE_UNITS * e and up
  logic [STEP_UNITS-1:0] unit_done_valid;
  logic [STEP_UNITS-1:0][TAG_W-1:0] unit_done_tag;
  logic [ENGINES-1:0] merge_wait;

  assign unit_done_valid[U_OPBUF] = tb_top.dut.step_opbuf.done_valid;
  assign unit_done_valid[U_WDEC] = tb_top.dut.step_wdec.done_valid;
  assign unit_done_valid[U_STATE] = tb_top.dut.step_state.done_valid;
  assign unit_done_tag[U_OPBUF] = tb_top.dut.step_opbuf.done_tag;
  assign unit_done_tag[U_WDEC] = tb_top.dut.step_wdec.done_tag;
  assign unit_done_tag[U_STATE] = tb_top.dut.step_state.done_tag;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign unit_done_valid[U_MAC+ENGINE_UNITS*e] = tb_top.dut.step_mac[e].done_valid;
    assign unit_done_valid[U_ACT+ENGINE_UNITS*e] = tb_top.dut.step_act[e].done_valid;
    assign unit_done_valid[U_CELL+ENGINE_UNITS*e] = tb_top.dut.step_cell[e].done_valid;
    assign unit_done_tag[U_MAC+ENGINE_UNITS*e] = tb_top.dut.step_mac[e].done_tag;
    assign unit_done_tag[U_ACT+ENGINE_UNITS*e] = tb_top.dut.step_act[e].done_tag;
    assign unit_done_tag[U_CELL+ENGINE_UNITS*e] = tb_top.dut.step_cell[e].done_tag;
    assign merge_wait[e] = tb_top.dut.col_bus[e].valid && !tb_top.dut.col_bus[e].ready;
  end

  // Steps in flight by tag. A weight beat belongs to the oldest step the decoder has not
  // reported, because the decoder reports in command order and its beats return in order.
  logic [STEP_TAGS-1:0] live = '0;
  logic [STEP_TAGS-1:0] weights_seen = '0;
  logic [STEP_TAGS-1:0] decoder_done = '0;
  logic [STEP_TAGS-1:0][STEP_UNITS-1:0] reported = '0;
  logic [STEP_TAGS-1:0][TENANT_W-1:0] step_tenant;
  longint step_order[STEP_TAGS];
  longint dispatches = 0;

  function automatic step_phase_e phase_of(int tag);
    if (!weights_seen[tag]) return STEP_DISPATCHED;
    if (!decoder_done[tag]) return STEP_WEIGHTS;
    return STEP_WRITEBACK;
  endfunction

  // Phase of the oldest step in flight, of any tenant or of one tenant (tenant below zero: any)
  function automatic step_phase_e phase_now(int tenant = -1);
    int oldest = -1;
    for (int tag = 0; tag < STEP_TAGS; tag++) begin
      if (live[tag] && (tenant < 0 || int'(step_tenant[tag]) == tenant) &&
          (oldest < 0 || step_order[tag] < step_order[oldest])) begin
        oldest = tag;
      end
    end
    return oldest < 0 ? STEP_IDLE : phase_of(oldest);
  endfunction

  function automatic int first_undecoded();
    int oldest = -1;
    for (int tag = 0; tag < STEP_TAGS; tag++) begin
      if (live[tag] && !decoder_done[tag] && (oldest < 0 || step_order[tag] < step_order[oldest])) oldest = tag;
    end
    return oldest;
  endfunction

  // Every sampler reads the state as it stood before the edge, so the tracker updates it with
  // nonblocking assignments
  always @(posedge tb_top.clk) begin
    automatic logic [STEP_TAGS-1:0] live_next = live;
    automatic logic [STEP_TAGS-1:0] weights_next = weights_seen;
    automatic logic [STEP_TAGS-1:0] decoder_next = decoder_done;
    automatic logic [STEP_TAGS-1:0][STEP_UNITS-1:0] reported_next = reported;
    automatic logic [STEP_UNITS-1:0] done_valid = unit_done_valid;
    automatic logic [STEP_UNITS-1:0][TAG_W-1:0] done_tag = unit_done_tag;
    if (!tb_top.rst_n) begin
      live_next = '0;
    end else begin
      if (tb_top.dut.wgt_rd.beat_valid) begin
        automatic int tag = first_undecoded();
        if (tag >= 0) weights_next[tag] = 1'b1;
      end
      if (done_valid[U_WDEC]) decoder_next[done_tag[U_WDEC]] = 1'b1;
      for (int unit = 0; unit < STEP_UNITS; unit++) begin
        if (done_valid[unit]) reported_next[done_tag[unit]][unit] = 1'b1;
      end
      for (int tag = 0; tag < STEP_TAGS; tag++) begin
        if (live_next[tag] && &reported_next[tag]) live_next[tag] = 1'b0;
      end
      if (tb_top.dut.step_wdec.cmd_valid && tb_top.dut.step_wdec.cmd_ready) begin
        automatic step_cmd_t cmd = tb_top.dut.step_wdec.cmd;
        live_next[cmd.tag] = 1'b1;
        weights_next[cmd.tag] = 1'b0;
        decoder_next[cmd.tag] = 1'b0;
        reported_next[cmd.tag] = '0;
        step_tenant[cmd.tag] <= cmd.tenant;
        step_order[cmd.tag] <= dispatches;
        dispatches <= dispatches + 1;
      end
    end
    live <= live_next;
    weights_seen <= weights_next;
    decoder_done <= decoder_next;
    reported <= reported_next;
  end

  // Layer, format and K of every dispatched step
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.dut.step_wdec.cmd_valid && tb_top.dut.step_wdec.cmd_ready) begin
      automatic step_cmd_t cmd = tb_top.dut.step_wdec.cmd;
      automatic int k = int'(cmd.k_x) + int'(cmd.k_h);
      automatic int columns = int'(cmd.in_width) + int'(cmd.rec_width);
      layer_type = cmd.ltype;
      gate_format = cmd.gate_fmt;
      proj_format = cmd.ltype != LT_PLSTM ? PROJ_NONE : cmd.proj_fmt == WF_INT4 ? PROJ_INT4 : PROJ_INT8;
      if (k == LANES) k_class = K_ONE_GROUP;
      else if (k == columns) k_class = K_DENSE;
      else k_class = K_MIDDLE;
      layer_cov.sample();
      gate_units_class = units_class(int'(phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_GATE)));
      proj_units_class = units_class(int'(phase_units(cmd.ltype, cmd.cells, cmd.proj, PH_PROJ)));
      engines_cov.sample();
    end
  end

  // Frames and active mask of every job that passed validation
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.dut.job.start_valid && tb_top.dut.job.start_ready &&
        tb_top.dut.job.start_status == ST_OK) begin
      automatic logic [STREAMS-1:0] mask = tb_top.dut.job.start_info.active_mask;
      frames = int'(tb_top.dut.job.start_info.frames);
      if ($onehot(mask)) mask_class = MASK_ONE;
      else if (&mask) mask_class = MASK_ALL;
      else mask_class = MASK_MIXED;
      job_cov.sample();
    end
  end

  // Completion records as handed to the completion writer
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.dut.cpl.valid && tb_top.dut.cpl.ready) begin
      status = tb_top.dut.cpl.rec.status;
      field = tb_top.dut.cpl.rec.field;
      completion_cov.sample();
    end
  end

  // Hits by kind and phase, for tests that repeat a stimulus until its bin is reached
  int fault_hits[5][4];
  int reset_hits[5][4];

  // Faults against the phase of the oldest step in flight, before this edge's updates
  function automatic void sample_fault(int kind);
    step_phase_e phase = phase_now();
    fault = kind * 4 + int'(phase);
    fault_hits[kind][phase]++;
    fault_cov.sample();
  endfunction

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.axi_rst_n) begin
      if (tb_top.m_axi_rvalid && tb_top.m_axi_rready && tb_top.m_axi_rresp != RESP_OKAY) sample_fault(FAULT_READ);
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && tb_top.m_axi_bresp != RESP_OKAY) sample_fault(FAULT_WRITE);
      if (tb_top.dut.cnt.deny_valid) sample_fault(FAULT_WINDOW);
      if (tb_top.dut.step_wdec.done_valid && tb_top.dut.step_wdec.done_status == ST_FORMAT) sample_fault(FAULT_ROW);
      if (tb_top.dut.job.start_valid && tb_top.dut.job.start_ready && tb_top.dut.job.start_status == ST_DESC) begin
        sample_fault(FAULT_DESC);
      end
    end
  end

  // Resets against the phase of the oldest step in flight, or of the tenant's own oldest step
  logic previous_rst_n = 1'b0;
  logic previous_axi_rst_n = 1'b0;
  logic [TENANTS-1:0] previous_reset_req = '0;
  logic [TENANTS-1:0] previous_abort_req = '0;
  logic [TENANTS-1:0] previous_drain_req = '0;
  logic [TENANTS-1:0] previous_enable = '0;

  function automatic void sample_reset(reset_kind_e kind, int tenant);
    reset_kind = kind;
    reset_phase = phase_now(tenant);
    reset_hits[kind][reset_phase]++;
    reset_cov.sample();
  endfunction

  function automatic void sample_command(command_e kind, logic [TENANTS-1:0] tenants);
    if (tenants == '0) return;
    command = kind;
    command_cov.sample();
  endfunction

  always @(posedge tb_top.clk) begin
    automatic logic [TENANTS-1:0] reset_req = tb_top.dut.ctrl.reset_req;
    automatic logic [TENANTS-1:0] abort_req = tb_top.dut.ctrl.abort_req;
    automatic logic [TENANTS-1:0] drain_req = tb_top.dut.ctrl.drain_req;
    automatic logic [TENANTS-1:0] enable = tb_top.dut.cfg.enable;
    if (previous_rst_n && !tb_top.rst_n) begin
      sample_reset(tb_top.axi_rst_n ? RESET_BLOCK : RESET_BOTH, -1);
    end else if (tb_top.rst_n && previous_axi_rst_n && !tb_top.axi_rst_n) begin
      sample_reset(RESET_MEMORY, -1);
    end
    if (tb_top.rst_n && previous_rst_n) begin
      for (int tenant = 0; tenant < TENANTS; tenant++) begin
        if (reset_req[tenant] && !previous_reset_req[tenant]) sample_reset(RESET_TENANT, tenant);
        if (abort_req[tenant] && !previous_abort_req[tenant]) sample_reset(RESET_ABORT, tenant);
      end
      sample_command(CMD_DRAIN, drain_req & ~previous_drain_req);
      sample_command(CMD_UNDRAIN, ~drain_req & previous_drain_req);
      sample_command(CMD_ABORT, abort_req & ~previous_abort_req);
      sample_command(CMD_UNABORT, ~abort_req & previous_abort_req);
      sample_command(CMD_RESET, reset_req & ~previous_reset_req);
      sample_command(CMD_ENABLE, enable & ~previous_enable);
      sample_command(CMD_DISABLE, ~enable & previous_enable);
    end
    previous_rst_n <= tb_top.rst_n;
    previous_axi_rst_n <= tb_top.axi_rst_n;
    previous_reset_req <= tb_top.rst_n ? reset_req : '0;
    previous_abort_req <= tb_top.rst_n ? abort_req : '0;
    previous_drain_req <= tb_top.rst_n ? drain_req : '0;
    previous_enable <= tb_top.rst_n ? enable : '0;
  end

  // Merge waits, sampled on the first cycle of each
  logic [ENGINES-1:0] previous_merge_wait = '0;

  always @(posedge tb_top.clk) begin
    automatic logic [ENGINES-1:0] waiting = (tb_top.rst_n && tb_top.axi_rst_n) ? merge_wait : '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (waiting[engine] && !previous_merge_wait[engine]) begin
        waiting_engine = engine;
        merge_wait_cov.sample();
      end
    end
    previous_merge_wait <= waiting;
  end

  // Stalls, sampled on the first cycle of each. A gap from the memory model is a read burst or
  // write response due for two cycles with its valid still low; the two cycles keep the check
  // clear of the order in which the model's process and this one run at an edge.
  logic [STALL_CHANNELS-1:0] stalled;
  logic [STALL_CHANNELS-1:0] previous_stalled = '0;

  function automatic bit read_gap();
    if (tb_top.m_axi_rvalid || tb_top.mem.reads_outstanding == 0) return 0;
    for (int id = 0; id < 16; id++) begin
      if (tb_top.mem.read_queue[id].size() != 0 && tb_top.mem.read_queue[id][0].ready_cycle + 2 <= tb_top.mem.cycle) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit response_gap();
    if (tb_top.m_axi_bvalid || tb_top.mem.writes_outstanding == 0) return 0;
    for (int id = 0; id < 16; id++) begin
      if (tb_top.mem.response_queue[id].size() != 0 &&
          tb_top.mem.response_queue[id][0].ready_cycle + 2 <= tb_top.mem.cycle &&
          !tb_top.mem.response_held(tb_top.mem.response_queue[id][0].addr)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge tb_top.clk) begin
    stalled = '0;
    if (tb_top.rst_n && tb_top.axi_rst_n) begin
      stalled[BP_AXI_AR] = tb_top.m_axi_arvalid && !tb_top.m_axi_arready;
      stalled[BP_AXI_AW] = tb_top.m_axi_awvalid && !tb_top.m_axi_awready;
      stalled[BP_AXI_W] = tb_top.m_axi_wvalid && !tb_top.m_axi_wready;
      stalled[BP_AXI_R] = read_gap();
      stalled[BP_AXI_B] = response_gap();
      stalled[BP_DESC_RD] = tb_top.dut.desc_rd.req_valid && !tb_top.dut.desc_rd.req_ready;
      stalled[BP_WEIGHT_RD] = tb_top.dut.wgt_rd.req_valid && !tb_top.dut.wgt_rd.req_ready;
      stalled[BP_BIAS_RD] = tb_top.dut.bias_rd.req_valid && !tb_top.dut.bias_rd.req_ready;
      stalled[BP_OPERAND_RD] = tb_top.dut.op_rd.req_valid && !tb_top.dut.op_rd.req_ready;
      stalled[BP_STATE_RD] = tb_top.dut.st_rd.req_valid && !tb_top.dut.st_rd.req_ready;
      stalled[BP_STATE_WR_REQ] = tb_top.dut.st_wr.req_valid && !tb_top.dut.st_wr.req_ready;
      stalled[BP_STATE_WR_DATA] = tb_top.dut.st_wr.data_valid && !tb_top.dut.st_wr.data_ready;
      stalled[BP_CPL_WR_REQ] = tb_top.dut.cpl_wr.req_valid && !tb_top.dut.cpl_wr.req_ready;
      stalled[BP_CPL_WR_DATA] = tb_top.dut.cpl_wr.data_valid && !tb_top.dut.cpl_wr.data_ready;
    end
    stalled[BP_LITE_AW] = tb_top.s_axil_awvalid && !tb_top.s_axil_awready;
    stalled[BP_LITE_W] = tb_top.s_axil_wvalid && !tb_top.s_axil_wready;
    stalled[BP_LITE_AR] = tb_top.s_axil_arvalid && !tb_top.s_axil_arready;
    stalled[BP_LITE_B] = tb_top.s_axil_bvalid && !tb_top.s_axil_bready;
    stalled[BP_LITE_R] = tb_top.s_axil_rvalid && !tb_top.s_axil_rready;
    for (int channel = 0; channel < STALL_CHANNELS; channel++) begin
      if (stalled[channel] && !previous_stalled[channel]) begin
        stall = stall_e'(channel);
        backpressure_cov.sample();
      end
    end
    previous_stalled <= stalled;
  end
endmodule
