// Reference projected-LSTM step at full size, bit-exact, timed from doorbell to interrupt, and its memory traffic
if (1) begin : ref_step
  localparam longint LIMIT = 80_000;

  // 512 live streams are 8 batches of 5 layers at 100 frames a second, on a 64-byte port at 400 MHz
  localparam real STEPS_PER_SECOND = 8.0 * 5.0 * 100.0;
  localparam real PORT_BYTES_PER_SECOND = 64.0 * 400.0e6;
  localparam real ESTIMATE_BYTES = 2.7e6;

  // Bytes of one step by the rule of the token buckets, over the gate and projection matrices
  function automatic longint step_bytes(layer_t layer);
    int rows = layer.cells * model.gates(layer);
    longint bytes = 0;
    bytes += layer.gate_fmt == 0 ? 2 * longint'(rows) * (layer.k_x + layer.k_h) :
        (5 * longint'(rows) * (layer.k_x + layer.k_h)) / 4;
    bytes += 8 * rows;
    if (layer.kind == PLSTM) begin
      bytes += layer.proj_fmt == 0 ? 2 * longint'(layer.proj) * layer.k_p : (5 * longint'(layer.proj) * layer.k_p) / 4;
      bytes += 8 * layer.proj;
    end
    return bytes + 64 * (layer.width_in + 2 * model.recurrent_width(layer) + model.output_width(layer)) +
           256 * model.cell_records(layer);
  endfunction

  task automatic test_ref_step();
    longint doorbell;
    longint cycles;
    longint read_beats;
    longint write_beats;
    longint bus_reads;
    longint bus_writes;
    longint unsigned counted_reads;
    longint unsigned counted_writes;
    longint rule_bytes;
    real rate;
    job_t job;
    layer_t layer;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("ref_step");
    mem.latency_min = 256;
    mem.latency_max = 256;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    setup_all_tenants();
    irq_mon.allowed = 16'h0001;
    job = model.read_job(list.jobs[0].desc);
    layer = model.read_layer(job.model_ptr + 64);
    rule_bytes = step_bytes(layer);

    read_beats = mem.read_beats;
    write_beats = mem.write_beats;
    post_batch(0);
    doorbell = lite.last_write_cycle;
    collect(16'h0001, 1, 1_000_000);
    cycles = irq_mon.last_rise[0] - doorbell;
    $display("ref_step cycles %0d", cycles);
    check(cycles <= LIMIT, $sformatf("doorbell to interrupt %0d cycles, limit %0d", cycles, LIMIT));

    // Traffic of the step on the bus and in the tenant's counters
    bus_reads = 64 * (mem.read_beats - read_beats);
    bus_writes = 64 * (mem.write_beats - write_beats);
    lite.reg_read64(tenant_reg(0, "READ_BYTES_LO"), counted_reads);
    lite.reg_read64(tenant_reg(0, "WRITE_BYTES_LO"), counted_writes);
    rate = real'(bus_reads + bus_writes) * STEPS_PER_SECOND;
    $display("ref_step bytes on the bus: %0d read, %0d written, %0d in all", bus_reads, bus_writes,
             bus_reads + bus_writes);
    $display("ref_step bytes counted for tenant 0: %0d read, %0d written", counted_reads, counted_writes);
    $display("ref_step bytes by the token bucket rule %0d, requirement estimate %.1f MB", rule_bytes,
             ESTIMATE_BYTES / 1.0e6);
    $display("ref_step traffic at 512 live streams %.2f GB/s of the port's %.1f GB/s", rate / 1.0e9,
             PORT_BYTES_PER_SECOND / 1.0e9);
    check(bus_reads > 0 && bus_writes > 0, "no traffic seen for the step");
    check(longint'(counted_reads) == bus_reads && longint'(counted_writes) == bus_writes,
          $sformatf("counters read %0d and wrote %0d bytes, the bus %0d and %0d", counted_reads, counted_writes,
                    bus_reads, bus_writes));
    check(rate < PORT_BYTES_PER_SECOND, $sformatf("512 live streams need %.2f GB/s", rate / 1.0e9));

    run_reference(0);
    check(model.charge == 36_864, $sformatf("case charges %0d array cycles, not one reference step", model.charge));
    check_results();
    finish("ref_step");
  endtask
end
