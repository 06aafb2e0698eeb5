// Step rate of steps back to back and the read port behind it, included after bnp_top_clients.svh

localparam int RATE_READ_IDS = 5;
localparam real RATE_MARGIN = 1.05;

typedef struct {
  longint weights;
  longint biases;
  longint operands;
  longint records;
} step_reads_t;

// Cumulative figures of the read port, from the master's ports
typedef struct {
  longint r_beats;
  longint id_beats[RATE_READ_IDS];
  longint open_cycles[RATE_READ_IDS];
} port_totals_t;

typedef struct {
  layer_t layer;
  real cycles;
  longint charge;
  longint beats;
  real bus_beats;
  real bound;
  int steps;
  longint extra_beats;
} rate_result_t;

port_totals_t port_totals;

// Set by a test, or by +rate_in_order, for a memory that serves reads oldest first
bit rate_in_order = 0;
int port_reads_open[RATE_READ_IDS];
int port_reads_peak[RATE_READ_IDS];

initial begin
  port_totals.r_beats = 0;
  for (int id = 0; id < RATE_READ_IDS; id++) begin
    port_totals.id_beats[id] = 0;
    port_totals.open_cycles[id] = 0;
    port_reads_open[id] = 0;
    port_reads_peak[id] = 0;
  end
end

// Read limits of the weight decoder, by the architecture: at most 24 weight bursts of 16
// beats in flight, and bias bursts of at most 8 beats. The weight limit is checked on the
// beats outstanding.
localparam int WEIGHT_READ_ID = 1;
localparam int BIAS_READ_ID = 2;
localparam int WEIGHT_BEATS_IN_FLIGHT = 24 * 16;
localparam int BIAS_BURST_BEATS = 8;
int weight_beats_open = 0;
int weight_beats_peak = 0;

// A burst is outstanding from its AR handshake to its last R beat
always @(posedge clk) begin
  if (!axi_rst_n) begin
    for (int id = 0; id < RATE_READ_IDS; id++) port_reads_open[id] = 0;
    weight_beats_open = 0;
  end else begin
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == WEIGHT_READ_ID) begin
      weight_beats_open += int'(m_axi_arlen) + 1;
      if (weight_beats_open > weight_beats_peak) weight_beats_peak = weight_beats_open;
      check(weight_beats_open <= WEIGHT_BEATS_IN_FLIGHT,
            $sformatf("cycle %0d: %0d weight beats requested and not returned", cycle, weight_beats_open));
    end
    if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == WEIGHT_READ_ID) weight_beats_open--;
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == BIAS_READ_ID) begin
      check(int'(m_axi_arlen) + 1 <= BIAS_BURST_BEATS,
            $sformatf("cycle %0d: bias burst of %0d beats", cycle, int'(m_axi_arlen) + 1));
    end
    for (int id = 0; id < RATE_READ_IDS; id++) port_totals.open_cycles[id] += port_reads_open[id];
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) < RATE_READ_IDS) begin
      port_reads_open[m_axi_arid]++;
      if (port_reads_open[m_axi_arid] > port_reads_peak[m_axi_arid]) begin
        port_reads_peak[m_axi_arid] = port_reads_open[m_axi_arid];
      end
    end
    if (m_axi_rvalid && m_axi_rready) begin
      port_totals.r_beats++;
      if (int'(m_axi_rid) < RATE_READ_IDS) begin
        port_totals.id_beats[m_axi_rid]++;
        if (m_axi_rlast && port_reads_open[m_axi_rid] > 0) port_reads_open[m_axi_rid]--;
      end
    end
  end
end

// Layers of a job's model, from byte 8 of the model header
function automatic int rate_layer_count(job_t job);
  return int'(expected_image.read_le(job.model_ptr + 8, 1));
endfunction

// Array cycles of one matrix of a step, by the interface's charge rule
function automatic longint rate_matrix_charge(int units, int rows_per_unit, int k);
  int per_group = k / LANES;
  int per_stream = STREAMS / (STREAMS < 16 ? STREAMS : 16);
  return longint'((units + 1) / 2) * rows_per_unit * (per_group > per_stream ? per_group : per_stream);
endfunction

function automatic longint rate_charge(layer_t layer);
  int per_unit = layer.kind == GRU ? 3 : layer.kind == FC ? 1 : 4;
  longint charge = rate_matrix_charge(layer.cells, per_unit, layer.k_x + layer.k_h);
  if (layer.kind == PLSTM) charge += rate_matrix_charge(layer.proj, 1, layer.k_p);
  return charge;
endfunction

// Read beats of one step as the memory formats give them
function automatic longint rate_weight_beats(int fmt, int rows, int k);
  longint groups = longint'(rows) * (k / LANES);
  int per_beat = fmt == 0 ? 512 / (16 * LANES) : (512 - 32) / (10 * LANES);
  return (groups + per_beat - 1) / per_beat;
endfunction

function automatic step_reads_t rate_reads(layer_t layer);
  step_reads_t reads;
  int gate_rows = layer.cells * (layer.kind == GRU ? 3 : layer.kind == FC ? 1 : 4);
  int recurrent = layer.kind == PLSTM ? layer.proj : layer.kind == FC ? 0 : layer.cells;
  reads.weights = rate_weight_beats(layer.gate_fmt, gate_rows, layer.k_x + layer.k_h);
  reads.biases = (gate_rows + 7) / 8;
  if (layer.kind == PLSTM) begin
    reads.weights += rate_weight_beats(layer.proj_fmt, layer.proj, layer.k_p);
    reads.biases += (layer.proj + 7) / 8;
  end
  reads.operands = layer.width_in + recurrent;
  reads.records = layer.kind == FC ? 0 : 2 * layer.cells;
  return reads;
endfunction

function automatic real rate_ratio(real part, real whole);
  return whole == 0.0 ? 0.0 : part / whole;
endfunction

// Port figures between two totals, over the cycles and steps between them. The peaks are
// those since port_reads_peak was last set.
function automatic void show_read_port(string what, port_totals_t first, port_totals_t last, longint cycles,
                                       longint steps);
  string ids = "";
  for (int id = 0; id < RATE_READ_IDS; id++) begin
    ids = {ids, $sformatf(" ID %0d %.1f beats per step, %.2f bursts outstanding on average, peak %0d;", id,
                          rate_ratio(real'(last.id_beats[id] - first.id_beats[id]), real'(steps)),
                          rate_ratio(real'(last.open_cycles[id] - first.open_cycles[id]), real'(cycles)),
                          port_reads_peak[id])};
  end
  $display("%s, R carried a beat in %.1f%% of %0d cycles;%s", what,
           100.0 * rate_ratio(real'(last.r_beats - first.r_beats), real'(cycles)), cycles, ids.substr(0, ids.len() - 2));
  $display("%s, at most %0d weight beats outstanding over the run (limit %0d)", what, weight_beats_peak,
           WEIGHT_BEATS_IN_FLIGHT);
endfunction

// Two batches of two jobs each on one layer, the second with more frames per job, at
// 256 cycles of latency and no back-pressure. A batch is timed from its doorbell to
// the AW of its last completion record, and the per-step figures are the differences
// between the batches over the difference of their steps, so the start and end of a
// batch cancel. With target zero the bound is 5% above the larger of the charge and the
// read beats of a step.
task automatic rate_measure(string name, longint target, output rate_result_t result);
  job_t job;
  layer_t layer;
  step_reads_t reads;
  longint start[2];
  longint span[2];
  longint bus_beats[2];
  int steps[2];
  port_totals_t opening;
  port_totals_t taken[2];
  longint restarts[$];
  longint gaps_min = -1;
  longint gaps_max = 0;
  real step_cycles;
  string rule = target != 0 ? "target" : "5% above the larger of charge and read beats";
  int latency;

  load_case(name);

  // +rate_latency=N measures at another latency, outside the targets' conditions
  latency = 256;
  void'($value$plusargs("rate_latency=%d", latency));
  if (latency != 256) $display("%s: measured at %0d cycles of latency, not the target's 256", name, latency);
  mem.latency_min = latency;
  mem.latency_max = latency;
  mem.backpressure_pct = 0;
  mem.read_in_order = rate_in_order || $test$plusargs("rate_in_order");
  if (mem.read_in_order) $display("%s: the memory serves ready reads oldest first", name);
  reset_block();
  check_identity();
  setup_all_tenants();
  irq_mon.allowed = 16'h0001;
  job = model.read_job(list.jobs[0].desc);
  layer = model.read_layer(job.model_ptr + 64);
  result.layer = layer;
  reads = rate_reads(layer);
  result.charge = rate_charge(layer);
  result.beats = reads.weights + reads.biases + reads.operands + reads.records;
  result.bound = target != 0 ? real'(target) : RATE_MARGIN * real'(result.charge > result.beats ? result.charge :
                                                                       result.beats);

  // Every job runs the one layer, and each batch has two or more jobs
  foreach (list.jobs[index]) begin
    job_t other = model.read_job(list.jobs[index].desc);
    check(rate_layer_count(other) == 1 && other.model_ptr == job.model_ptr,
          $sformatf("%s: job %0d does not run the case's one layer", name, index));
  end

  for (int batch = 0; batch < 2; batch++) begin
    logic [15:0] mask;
    int jobs = batch_jobs(batch, mask);
    longint last = -1;
    longint beats = mem.read_beats;
    check(jobs >= 2, $sformatf("%s: batch %0d has %0d jobs", name, batch, jobs));
    steps[batch] = 0;
    foreach (list.jobs[index]) begin
      if (list.jobs[index].batch == batch) begin
        job = model.read_job(list.jobs[index].desc);
        steps[batch] += job.frames;
      end
    end
    opening = port_totals;
    for (int id = 0; id < RATE_READ_IDS; id++) port_reads_peak[id] = port_reads_open[id];
    post_batch(batch);
    start[batch] = lite.last_write_cycle;
    collect(mask, jobs, 4 * longint'(steps[batch]) * longint'(result.bound) + 100_000);
    foreach (completion_aws[index]) begin
      if (completion_aws[index].cycle >= start[batch] && completion_aws[index].cycle > last) begin
        last = completion_aws[index].cycle;
      end
    end
    check(last > start[batch], $sformatf("%s: no completion record of batch %0d on the bus", name, batch));
    span[batch] = last - start[batch];
    bus_beats[batch] = mem.read_beats - beats;
    taken[batch].r_beats = port_totals.r_beats - opening.r_beats;
    for (int id = 0; id < RATE_READ_IDS; id++) begin
      taken[batch].id_beats[id] = port_totals.id_beats[id] - opening.id_beats[id];
      taken[batch].open_cycles[id] = port_totals.open_cycles[id] - opening.open_cycles[id];
    end
    $display("%s: batch %0d, %0d steps of 2 jobs in %0d cycles from doorbell to the last completion record", name,
             batch, steps[batch], span[batch]);
  end

  // Steady state, from the difference of the batches
  check(steps[1] > steps[0] && span[1] > span[0], $sformatf("%s: batches of %0d and %0d steps took %0d and %0d cycles",
                                                            name, steps[0], steps[1], span[0], span[1]));
  step_cycles = real'(span[1] - span[0]) / real'(steps[1] - steps[0]);
  result.cycles = step_cycles;
  result.bus_beats = real'(bus_beats[1] - bus_beats[0]) / real'(steps[1] - steps[0]);
  $display("%s: %.0f cycles per step over the %0d steps between the batches, bound %.0f (%s)", name, step_cycles,
           steps[1] - steps[0], result.bound, rule);
  $display("%s: charge %0d array cycles, read beats %0d (weights %0d, biases %0d, x and h %0d, cell records %0d)", name,
           result.charge, result.beats, reads.weights, reads.biases, reads.operands, reads.records);
  $display("%s: per step %.3f of the charge and %.3f of the read beats", name, rate_ratio(step_cycles, result.charge),
           rate_ratio(step_cycles, result.beats));
  $display("%s: %.1f read beats per step on the bus", name, result.bus_beats);
  show_read_port({name, ": read port at steady state"}, taken[0], taken[1], span[1] - span[0], steps[1] - steps[0]);

  // The gate matrix is read from its start once a step, so its first burst marks the step
  // on the bus
  foreach (weight_reads[index]) begin
    if (weight_reads[index].addr == layer.gate_wptr && weight_reads[index].cycle >= start[1]) begin
      restarts.push_back(weight_reads[index].cycle);
    end
  end
  for (int index = 1; index < restarts.size(); index++) begin
    longint gap = restarts[index] - restarts[index-1];
    if (gaps_min < 0 || gap < gaps_min) gaps_min = gap;
    if (gap > gaps_max) gaps_max = gap;
  end
  if (restarts.size() > 1) begin
    $display("%s: first gate weight burst of batch 1 every %.0f cycles (%0d to %0d) over %0d steps", name,
             real'(restarts[$] - restarts[0]) / real'(restarts.size() - 1), gaps_min, gaps_max, restarts.size());
  end

  result.steps = steps[0] + steps[1];
  result.extra_beats = bus_beats[1] - bus_beats[0] - longint'(steps[1] - steps[0]) * result.beats;
endtask

// Traffic, bit-exact results and the model's charge, then the bound. A failed check ends the
// simulation, so the bound comes last, where a miss still shows that everything else passed.
task automatic rate_check(string name, rate_result_t result);
  check(result.extra_beats == 0,
        $sformatf("%s: %0d read beats over the formats' %0d a step on the steps between the batches", name,
                  result.extra_beats, result.beats));
  run_reference(0);
  run_reference(1);
  check(want_charge[0] == longint'(result.steps) * result.charge,
        $sformatf("%s: the model charges %0d array cycles for %0d steps, the charge rule %0d a step", name,
                  want_charge[0], result.steps, result.charge));
  check_results();
  check(result.cycles <= result.bound, $sformatf("%s: %.0f cycles per step back to back, bound %.0f", name,
                                                 result.cycles, result.bound));
endtask
