// Every descriptor field code of the validation table, one invalid job each, pnr build
if (1) begin : desc_fields
  localparam int TENANT = 0;
  localparam int MAX_COLS = 64 * LANES;
  localparam longint LIMIT = 200_000;

  typedef struct {
    int code;
    int layer;
    int offset;
    int bytes;
  } patch_t;

  // Writes a field into both images and returns its old value
  function automatic longint unsigned poke(addr_t addr, int bytes, longint unsigned value);
    longint unsigned old = mem.image.read_le(addr, bytes);
    mem.image.write_le(addr, bytes, value);
    expected_image.write_le(addr, bytes, value);
    return old;
  endfunction

  // Field values that break exactly one rule, in table order. Layer -1 is the job descriptor,
  // layer -2 the model header.
  function automatic longint unsigned bad_value(patch_t patch, longint unsigned old);
    case (patch.code)
      'h01, 'h02, 'h11, 'h22, 'h23, 'h26: return 0;
      'h08: return 64'h1 << STREAMS;
      'h10: return old ^ 1;
      'h20: return old | 4;
      'h21: return old + 1;
      'h24, 'h25: return 64'h100;
      'h27: return old + LANES;
      'h2C: return 48;
      default: return old | 8;
    endcase
  endfunction

  task automatic test_desc_fields();
    patch_t patches[$];
    int next = 0;
    int failures = 0;
    int size;
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("desc_fields");
    mem.latency_min = 1;
    mem.latency_max = 100;
    mem.backpressure_pct = 20;
    lite.backpressure_max = 12;
    reset_block();
    check_identity();
    irq_mon.allowed = 16'h1 << TENANT;
    setup_tenant(list.tenants[list.find_tenant(TENANT)]);
    size = list.tenants[list.find_tenant(TENANT)].dring_size;

    patches = '{'{'h01, -1, 6, 1}, '{'h02, -1, 8, 8}, '{'h08, -1, 16, 8}, '{'h03, -1, 24, 8}, '{'h04, -1, 32, 8},
                '{'h05, -1, 40, 8}, '{'h06, -1, 48, 8}, '{'h07, -1, 56, 8}, '{'h10, -2, 0, 4}, '{'h11, -2, 8, 1},
                '{'h20, 0, 0, 1}, '{'h21, 0, 2, 2}, '{'h22, 0, 4, 2}, '{'h23, 0, 6, 2}, '{'h24, 0, 8, 2},
                '{'h25, 0, 10, 2}, '{'h26, 0, 12, 2}, '{'h27, 1, 2, 2}, '{'h28, 0, 16, 8}, '{'h29, 0, 24, 8},
                '{'h2A, 0, 32, 8}, '{'h2B, 0, 40, 8}, '{'h2C, 0, 50, 1}};

    foreach (patches[entry]) begin
      automatic patch_t patch = patches[entry];
      automatic int index = job_index(TENANT, next);
      automatic addr_t desc = list.jobs[index].desc;
      automatic addr_t model_ptr = model.read_job(desc).model_ptr;
      automatic addr_t addr;
      automatic longint unsigned old;
      automatic cpl_t got;
      if (patch.layer == -1) addr = desc + addr_t'(patch.offset);
      else if (patch.layer == -2) addr = model_ptr + addr_t'(patch.offset);
      else addr = model_ptr + 64 + addr_t'(128 * patch.layer + patch.offset);
      old = mem.image.read_le(addr, patch.bytes);
      void'(poke(addr, patch.bytes, bad_value(patch, old)));
      expect_plain(index);
      check(want_records[job_id_of(index)].field == patch.code,
            $sformatf("reference model gives field %0h for the %0h patch", want_records[job_id_of(index)].field,
                      patch.code));
      ring_doorbell(TENANT, (next + 1) % size);
      next++;
      wait_record(job_id_of(index), 16'h1 << TENANT, LIMIT);
      got = got_records[job_id_of(index)];
      $display("field %0h: record %0d/%0h/%0d/%0d", patch.code, got.status, got.field, got.layer, got.frame);
      if (patch.layer != -1) void'(poke(addr, patch.bytes, old));
      failures++;
    end

    // The in_width rule on I + R, with I a multiple of LANES
    begin
      automatic int index = job_index(TENANT, next);
      automatic addr_t addr = model.read_job(list.jobs[index].desc).model_ptr + 64 + 2;
      automatic longint unsigned old = poke(addr, 2, MAX_COLS);
      expect_plain(index);
      check(want_records[job_id_of(index)].field == 'h21, "reference model misses the I + R rule");
      ring_doorbell(TENANT, (next + 1) % size);
      next++;
      wait_record(job_id_of(index), 16'h1 << TENANT, LIMIT);
      void'(poke(addr, 2, old));
      failures++;
    end

    // The unpatched job runs
    begin
      automatic int index = job_index(TENANT, next);
      expect_plain(index);
      ring_doorbell(TENANT, (next + 1) % size);
      next++;
      wait_record(job_id_of(index), 16'h1 << TENANT, LIMIT);
    end

    check_outcome('0);
    check_counter(TENANT, "ERRORS_LO", failures);
    check_counter(TENANT, "JOBS_LO", next);
    finish("desc_fields");
  endtask
end
