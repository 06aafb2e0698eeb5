// Every field the memory formats call ignored, filled with nonzero bits, pnr build
if (1) begin : ignored_fields
  localparam int TENANT = 0;
  localparam int JOBS = 2;
  localparam longint LIMIT = 400_000;
  localparam int HEADER_BYTES = 64;
  localparam int LAYER_BYTES = 128;
  localparam int RQ_PAIRS = 10;

  int patched_bytes = 0;
  int patched_slots = 0;

  // The same bits go into the memory and the reference image
  function automatic void patch_byte(addr_t addr, byte unsigned bits, byte unsigned mask = 8'hFF);
    byte unsigned value = (mem.image.get_byte(addr) & ~mask) | (bits & mask);
    mem.image.set_byte(addr, value);
    expected_image.set_byte(addr, value);
    patched_bytes++;
  endfunction

  function automatic byte unsigned junk();
    return byte'(stimulus.range(255, 1));
  endfunction

  // Group slots of a matrix's last beat past its last group
  function automatic void patch_last_beat(addr_t pointer, int fmt, int rows, int k);
    int per_beat = fmt == 0 ? 512 / (16 * LANES) : 480 / (10 * LANES);
    int groups = rows * k / LANES;
    int used = groups % per_beat;
    addr_t last = pointer + addr_t'(64 * ((groups - 1) / per_beat));
    int first_bit;
    int end_bit;
    if (used == 0) return;
    patched_slots += per_beat - used;
    first_bit = fmt == 0 ? 16 * LANES * used : 10 * LANES * used;
    end_bit = fmt == 0 ? 512 : 480;
    for (int bit_index = first_bit; bit_index < end_bit; bit_index++) begin
      patch_byte(last + addr_t'(bit_index / 8), junk(), 8'h1 << (bit_index % 8));
    end

    // End-of-row flags of the unused INT4 slots; the spare bits above them stay zero
    if (fmt != 0) begin
      for (int slot = used; slot < per_beat; slot++) begin
        patch_byte(last + addr_t'((480 + slot) / 8), 8'hFF, 8'h1 << ((480 + slot) % 8));
      end
    end
  endfunction

  // b_h of rows whose b_h is not used
  function automatic void patch_unused_bh(addr_t bias, int rows);
    for (int row = 0; row < rows; row++) begin
      for (int offset = 4; offset < 8; offset++) patch_byte(bias + addr_t'(8 * row + offset), junk());
    end
  endfunction

  function automatic void patch_job(addr_t desc);
    job_t job = model.read_job(desc);
    int layers = int'(expected_image.read_le(job.model_ptr + 8, 1));

    // Descriptor bits 63:56 and the model header's version
    patch_byte(desc + 7, junk());
    for (int offset = 4; offset < 8; offset++) patch_byte(job.model_ptr + addr_t'(offset), junk());

    for (int index = 0; index < layers; index++) begin
      addr_t base = job.model_ptr + addr_t'(HEADER_BYTES + LAYER_BYTES * index);
      layer_t layer = model.read_layer(base);
      int rows = layer.cells * model.gates(layer);

      // Layer bits 15:8, 127:112 and 1023:704, and bits 31:22 of every requantization pair
      patch_byte(base + 1, junk());
      patch_byte(base + 14, junk());
      patch_byte(base + 15, junk());
      for (int offset = 88; offset < LAYER_BYTES; offset++) patch_byte(base + addr_t'(offset), junk());
      for (int pair = 0; pair < RQ_PAIRS; pair++) begin
        patch_byte(base + addr_t'(48 + 4 * pair + 2), junk(), 8'hC0);
        patch_byte(base + addr_t'(48 + 4 * pair + 3), junk());
      end

      patch_last_beat(layer.gate_wptr, layer.gate_fmt, rows, layer.k_x + layer.k_h);
      if (layer.kind == PLSTM) begin
        patch_last_beat(layer.proj_wptr, layer.proj_fmt, layer.proj, layer.k_p);
        patch_unused_bh(layer.proj_bptr, layer.proj);
      end
      if (layer.kind == FC) patch_unused_bh(layer.gate_bptr, layer.cells);
    end
  endfunction

  task automatic test_ignored_fields();
    int info;
    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("ignored_fields");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    info = list.find_tenant(TENANT);
    setup_tenant(list.tenants[info], 4);
    irq_mon.allowed = 16'h1 << TENANT;

    foreach (list.jobs[index]) patch_job(list.jobs[index].desc);
    $display("ignored_fields: %0d bytes patched, %0d unused group slots", patched_bytes, patched_slots);
    check(patched_slots > 0, "no matrix of the case leaves a group slot unused");
    foreach (list.jobs[index]) begin
      expect_plain(index);
      check(want_records[job_id_of(index)].status == ST_OK,
            $sformatf("model fails job %0h on ignored bits", job_id_of(index)));
    end

    ring_doorbell(TENANT, JOBS);
    collect_tenant(TENANT, JOBS, LIMIT);
    check_outcome(16'h1 << TENANT);
    finish("ignored_fields");
  endtask
end
