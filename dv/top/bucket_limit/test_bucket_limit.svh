// A rate-limited heavy tenant beside two weighted ones, pnr build.
// Every step charges 96 rows on each engine x 22 groups = 2,112 array cycles.
if (1) begin : bucket_limit
  localparam int LIMITED = 1;
  localparam int HEAVIER = 2;
  localparam int LIGHTER = 3;
  localparam int RATE = 512;
  localparam longint DEPTH = 8192;
  localparam longint WARMUP = 100_000;
  localparam longint MEASURE = 600_000;
  localparam real TOLERANCE = 0.03;

  // Bytes a step takes from the bucket, by the rule of the token buckets
  function automatic longint step_bytes(int index);
    job_t job = model.read_job(list.jobs[index].desc);
    layer_t layer = model.read_layer(job.model_ptr + 64);
    int rows = layer.cells * model.gates(layer);
    int k = layer.k_x + layer.k_h;
    longint weights = layer.gate_fmt == 0 ? 2 * rows * k : (5 * rows * k) / 4;
    return weights + 8 * rows + 64 * (layer.width_in + 2 * model.recurrent_width(layer) + model.output_width(layer)) +
           256 * model.cell_records(layer);
  endfunction

  task automatic read_bytes(int tenant, output longint bytes);
    longint unsigned reads;
    longint unsigned writes;
    lite.reg_read64(tenant_reg(tenant, "READ_BYTES_LO"), reads);
    lite.reg_read64(tenant_reg(tenant, "WRITE_BYTES_LO"), writes);
    bytes = longint'(reads + writes);
  endtask

  task automatic test_bucket_limit();
    longint unsigned cycles_start[16];
    longint unsigned cycles_stop[16];
    longint bytes_start;
    longint bytes_stop;
    longint start;
    longint measured;
    longint allowed;
    longint step;
    real ratio;
    real achieved;

    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("bucket_limit");
    mem.latency_min = 20;
    mem.latency_max = 100;
    mem.backpressure_pct = 10;
    reset_block();
    check_identity();
    setup_tenant(list.tenants[list.find_tenant(LIMITED)], 8);
    setup_tenant(list.tenants[list.find_tenant(HEAVIER)], 4);
    setup_tenant(list.tenants[list.find_tenant(LIGHTER)], 2);
    lite.reg_write(regs("BUCKET_DEPTH", LIMITED), 32'(DEPTH));
    lite.reg_write(regs("BUCKET_RATE", LIMITED), regs("BUCKET_LIMIT_EN") | RATE);
    irq_mon.allowed = (16'h1 << LIMITED) | (16'h1 << HEAVIER) | (16'h1 << LIGHTER);
    step = step_bytes(job_index(LIMITED, 0));
    $display("limited tenant: %0d bytes per step against %0d bytes per cycle", step, RATE / 256);

    foreach (list.tenants[index]) ring_doorbell(list.tenants[index].tenant, 6);
    wait_cycles(WARMUP);
    start = cycle;
    foreach (list.tenants[index]) begin
      automatic int tenant = list.tenants[index].tenant;
      lite.reg_read64(tenant_reg(tenant, "ARRAY_CYCLES_LO"), cycles_start[tenant]);
    end
    read_bytes(LIMITED, bytes_start);
    wait_cycles(MEASURE);
    read_bytes(LIMITED, bytes_stop);
    foreach (list.tenants[index]) begin
      automatic int tenant = list.tenants[index].tenant;
      lite.reg_read64(tenant_reg(tenant, "ARRAY_CYCLES_LO"), cycles_stop[tenant]);
    end
    measured = cycle - start;

    // The two unlimited tenants keep 2:1
    ratio = real'(cycles_stop[HEAVIER] - cycles_start[HEAVIER]) /
            real'((cycles_stop[HEAVIER] - cycles_start[HEAVIER]) + (cycles_stop[LIGHTER] - cycles_start[LIGHTER]));
    $display("array cycles over %0d cycles: limited %0d, heavier %0d, lighter %0d, heavier share %0.4f", measured,
             cycles_stop[LIMITED] - cycles_start[LIMITED], cycles_stop[HEAVIER] - cycles_start[HEAVIER],
             cycles_stop[LIGHTER] - cycles_start[LIGHTER], ratio);
    check(ratio >= 2.0 / 3.0 - TOLERANCE && ratio <= 2.0 / 3.0 + TOLERANCE,
          $sformatf("heavier tenant has %0.4f of the two unlimited tenants' cycles", ratio));

    // Bytes of the limited tenant within its refill, its depth and the steps dispatched around the edges
    allowed = (longint'(RATE) * measured) / 256 + DEPTH + 2 * step;
    achieved = real'(bytes_stop - bytes_start) / real'(measured);
    $display("limited tenant: %0d bytes, %0.3f per cycle, %0d allowed", bytes_stop - bytes_start, achieved, allowed);
    check(bytes_stop - bytes_start <= allowed, $sformatf("limited tenant moved %0d bytes, %0d allowed",
                                                          bytes_stop - bytes_start, allowed));
    check(achieved >= 0.5 * real'(RATE) / 256.0, $sformatf("limited tenant reached only %0.3f bytes per cycle", achieved));
    check(mem.protocol_errors == 0, "AXI4 protocol errors");
    check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
    check(irq_mon.errors == 0, "interrupt errors");
    finish("bucket_limit");
  endtask
end
