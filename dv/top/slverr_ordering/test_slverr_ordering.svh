// SLVERR on weights with the failing job's writes still open, and a mid-row kill, pnr build
if (1) begin : slverr_ordering
  localparam int SUBJECT = 2;
  localparam int NEIGHBOUR = 7;
  localparam int FAIL_FROM_ROW = 400;
  localparam int MID_ROW = 40;

  // Error range over part of a job's gate weights, in beats
  function automatic range_t weight_beats(int index, int first_beat, int beats);
    job_t job = model.read_job(list.jobs[index].desc);
    layer_t layer = model.read_layer(job.model_ptr + 64);
    range_t span;
    span.first = layer.gate_wptr + addr_t'(64 * first_beat);
    span.last = span.first + addr_t'(64 * beats);
    return span;
  endfunction

  function automatic longint first_error_after(int tenant, longint after);
    foreach (error_beats[index]) begin
      if (error_beats[index].tenant == tenant && error_beats[index].cycle >= after) return error_beats[index].cycle;
    end
    return -1;
  endfunction

  task automatic test_slverr_ordering();
    logic [15:0] both;
    range_t failing[$];
    range_t spans[$];
    range_t span;
    int first_job;
    int second_job;
    int third_job;
    int open_at_error;
    longint phase_start;
    longint error_cycle;
    longint last_b;
    longint record_cycle;
    longint next_neighbour_read;
    addr_t record;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("slverr_ordering");
    mem.latency_min = 20;
    mem.latency_max = 150;
    mem.write_latency_min = 2500;
    mem.write_latency_max = 3000;
    mem.backpressure_pct = 10;
    reset_block();
    check_identity();
    foreach (list.tenants[info]) setup_tenant(list.tenants[info], 4);
    both = (16'h1 << SUBJECT) | (16'h1 << NEIGHBOUR);
    irq_mon.allowed = both;

    // J1 fails late in its first step, J2 runs beside it, the neighbour runs throughout
    first_job = job_index(SUBJECT, 0);
    second_job = job_index(SUBJECT, 1);
    span = weight_beats(first_job, FAIL_FROM_ROW, 512 - FAIL_FROM_ROW);
    failing.push_back(span);
    mem.add_error_range(span.first, span.last - 1, 0, 2'b10);
    job_written(list.jobs[first_job].desc, spans);
    expect_job(first_job, '{window_of(SUBJECT)}, failing);
    check(want_records[job_id_of(first_job)].status == ST_BUS, "model gives no bus error for J1");
    expect_plain(second_job);
    for (int slot = 0; slot < 4; slot++) expect_plain(job_index(NEIGHBOUR, slot));
    phase_start = cycle;
    ring_doorbell(NEIGHBOUR, 4);
    ring_doorbell(SUBJECT, 2);
    wait_record(job_id_of(first_job), both, 1_000_000);
    wait_record(job_id_of(second_job), both, 1_000_000);
    mem.error_ranges.delete();

    // Writes of J1 open when its first error beat came back
    error_cycle = first_error_after(SUBJECT, phase_start);
    check(error_cycle >= 0, "no error beat seen for J1");
    open_at_error = 0;
    last_b = -1;
    foreach (write_log[index]) begin
      if (!in_spans(write_log[index].addr, write_log[index].len, spans)) continue;
      if (write_log[index].aw_cycle < error_cycle && write_log[index].b_cycle > error_cycle) open_at_error++;
      if (write_log[index].b_cycle > last_b) last_b = write_log[index].b_cycle;
    end
    foreach (writes_waiting[id, index]) begin
      check(!in_spans(writes_waiting[id][index].addr, writes_waiting[id][index].len, spans),
            $sformatf("write of J1 at %h still open after its completion", writes_waiting[id][index].addr));
    end
    $display("J1: error beat at %0d with %0d of its writes open, last B at %0d", error_cycle, open_at_error, last_b);
    check(open_at_error >= 2, $sformatf("only %0d writes of J1 were open at its error", open_at_error));
    record = record_addr(SUBJECT, job_id_of(first_job));
    record_cycle = record_aw_cycle(record);
    check(record != 0 && record_cycle >= 0, "no completion write seen for J1");
    $display("J1: record written at %0d", record_cycle);
    check(record_cycle > last_b, $sformatf("J1 record written at %0d, before the last B of its writes at %0d",
                                           record_cycle, last_b));

    // Kill in the middle of a row, with the neighbour's step next on the array
    third_job = job_index(SUBJECT, 2);
    failing.delete();
    span = weight_beats(third_job, 2 * MID_ROW + 1, 1);
    failing.push_back(span);
    mem.add_error_range(span.first, span.last - 1, 0, 2'b10);
    expect_job(third_job, '{window_of(SUBJECT)}, failing);
    check(want_records[job_id_of(third_job)].status == ST_BUS, "model gives no bus error for J3");
    for (int slot = 4; slot < 8; slot++) expect_plain(job_index(NEIGHBOUR, slot));
    phase_start = cycle;
    ring_doorbell(NEIGHBOUR, 8);
    wait_cycles(3000);
    ring_doorbell(SUBJECT, 3);
    wait_record(job_id_of(third_job), both, 1_000_000);
    mem.error_ranges.delete();
    error_cycle = first_error_after(SUBJECT, phase_start);
    check(error_cycle >= 0, "no error beat seen for J3");
    next_neighbour_read = -1;
    foreach (weight_reads[index]) begin
      if (weight_reads[index].tenant == NEIGHBOUR && weight_reads[index].cycle > error_cycle) begin
        next_neighbour_read = weight_reads[index].cycle;
        break;
      end
    end
    check(next_neighbour_read >= 0 && next_neighbour_read - error_cycle < 10_000,
          $sformatf("neighbour weight read at %0d after the J3 error at %0d", next_neighbour_read, error_cycle));

    wait_records(11, both, 2_000_000);
    check_counter(SUBJECT, "ERRORS_LO", 2);
    check_counter(SUBJECT, "JOBS_LO", 3);
    check_outcome(16'h1 << NEIGHBOUR);
    finish("slverr_ordering");
  endtask
end
