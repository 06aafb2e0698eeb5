// One tenant draws every fault and a reset while two others run, pnr build
module tb_isolation;
  `include "bnp_top_bench.svh"
  `include "bnp_top_tasks.svh"

  localparam int OFFENDER = 3;
  localparam int FIRST = 6;
  localparam int SECOND = 11;
  localparam int RING = 16;

  initial begin
    logic [31:0] value;
    logic [15:0] everyone;
    logic [15:0] others;
    range_t own[$];
    range_t none[$];
    range_t failing[$];
    int index;
    int others_jobs;
    longint reset_cycle;
    longint start;
    longint unsigned denials;
    layer_t layer;
    job_t job;
    range_t span;

    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("isolation");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    foreach (list.tenants[info]) setup_tenant(list.tenants[info], 4);
    everyone = (16'h1 << OFFENDER) | (16'h1 << FIRST) | (16'h1 << SECOND);
    others = (16'h1 << FIRST) | (16'h1 << SECOND);
    irq_mon.allowed = everyone;
    own.push_back(window_of(OFFENDER));

    // The other two tenants run every job they have
    others_jobs = 0;
    foreach (list.jobs[job_entry]) begin
      if (list.jobs[job_entry].tenant != OFFENDER) begin
        expect_plain(job_entry);
        others_jobs++;
      end
    end
    ring_doorbell(FIRST, 6);
    ring_doorbell(SECOND, 6);

    // Weight pointer into another tenant's window
    index = job_index(OFFENDER, 0);
    expect_job(index, own, none);
    check(want_records[job_id_of(index)].status == ST_WINDOW, "model gives no window denial for the first job");
    ring_doorbell(OFFENDER, 1);
    wait_record(job_id_of(index), everyone, 400_000);

    // End-of-row flag one group early
    index = job_index(OFFENDER, 1);
    expect_job(index, own, none);
    check(want_records[job_id_of(index)].status == ST_FORMAT, "model gives no format fault for the second job");
    ring_doorbell(OFFENDER, 2);
    wait_record(job_id_of(index), everyone, 400_000);

    // SLVERR on the second half of the weights
    index = job_index(OFFENDER, 2);
    job = model.read_job(list.jobs[index].desc);
    layer = model.read_layer(job.model_ptr + 64);
    span.first = layer.gate_wptr + 64 * 100;
    span.last = layer.gate_wptr + model.weight_span(layer.gate_fmt, layer.cells * 4, layer.k_x + layer.k_h);
    failing.push_back(span);
    mem.add_error_range(span.first, span.last - 1, 0, 2'b10);
    expect_job(index, own, failing);
    check(want_records[job_id_of(index)].status == ST_BUS, "model gives no bus error for the third job");
    ring_doorbell(OFFENDER, 3);
    wait_record(job_id_of(index), everyone, 400_000);
    mem.error_ranges.delete();

    // A clean job of the offender between the faults
    index = job_index(OFFENDER, 3);
    expect_plain(index);
    ring_doorbell(OFFENDER, 4);
    wait_record(job_id_of(index), everyone, 400_000);
    read_tenant(OFFENDER, "ERR_STATUS", value);
    check(value == regs("ERR_JOB_ERROR"), $sformatf("offender ERR_STATUS reads %h after three failed jobs", value));
    check_counter(OFFENDER, "ERRORS_LO", 3);
    check_counter(OFFENDER, "JOBS_LO", 4);
    lite.reg_read64(tenant_reg(OFFENDER, "DENIALS_LO"), denials);
    check(denials >= 1, "no denial counted for the pointer outside the window");

    // Two long jobs hold both slots, three more wait, then two bad doorbells
    ring_doorbell(OFFENDER, 6);
    poll_register(tenant_reg(OFFENDER, "DRING_HEAD"), 32'hFFFF, 6, 200_000, "offender head");
    ring_doorbell(OFFENDER, 9);
    lite.reg_write(tenant_reg(OFFENDER, "DRING_TAIL"), RING);
    lite.reg_write(tenant_reg(OFFENDER, "DRING_TAIL"), 6);
    expect_tenant(OFFENDER, "DRING_TAIL", 9);
    expect_tenant(OFFENDER, "DRING_HEAD", 6);
    read_tenant(OFFENDER, "ERR_STATUS", value);
    check(value == (regs("ERR_JOB_ERROR") | regs("ERR_DB_RANGE") | regs("ERR_DB_OVERRUN")),
          $sformatf("offender ERR_STATUS reads %h after the bad doorbells", value));
    read_tenant(OFFENDER, "INT_STATUS", value);
    check(value[1] == 1'b1, $sformatf("offender INT_STATUS reads %h after the bad doorbells", value));
    check(irq[OFFENDER] === 1'b1, "offender irq low after the bad doorbells");
    check_counter(OFFENDER, "ERRORS_LO", 5);

    // Reset with the offender's bursts in flight at a long latency
    mem.latency_min = 1000;
    mem.latency_max = 1500;
    wait_cycles(300);
    start = cycle;
    while (bursts_open(OFFENDER) == 0) begin
      @(negedge clk);
      if (cycle - start > 200_000) $fatal(1, "offender never had a burst in flight");
    end
    lite.reg_write(regs("RESET"), 32'h1 << OFFENDER);
    reset_cycle = cycle;
    lite.reg_read(regs("IN_RESET"), value);
    check(value == 32'h1 << OFFENDER, $sformatf("IN_RESET reads %h right after RESET", value));
    lite.reg_read(regs("RESET"), value);
    check(value == 32'h1 << OFFENDER, $sformatf("RESET reads %h right after RESET", value));
    expect_slverr_read(tenant_reg(OFFENDER, "DRING_HEAD"), "offender page in reset");
    expect_slverr_write(tenant_reg(OFFENDER, "INT_ENABLE"), 3, "offender page in reset");
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (cycle - reset_cycle > 100_000) $fatal(1, "IN_RESET never cleared");
      if (value[OFFENDER]) continue;
      check(bursts_open(OFFENDER) == 0, $sformatf("IN_RESET cleared with %0d reads and %0d writes of the tenant open",
                                                 reads_open[OFFENDER], writes_open[OFFENDER]));
    end while (value[OFFENDER]);
    $display("offender reset took %0d cycles", cycle - reset_cycle);
    mem.latency_min = 1;
    mem.latency_max = 200;

    // Rings and interrupt state cleared, setup and counters kept
    expect_tenant(OFFENDER, "DRING_HEAD", 0);
    expect_tenant(OFFENDER, "DRING_TAIL", 0);
    expect_tenant(OFFENDER, "CRING_PROD", 0);
    expect_tenant(OFFENDER, "CRING_CONS", 0);
    expect_tenant(OFFENDER, "INT_STATUS", 0);
    expect_tenant(OFFENDER, "ERR_STATUS", 0);
    expect_tenant(OFFENDER, "INT_ENABLE", 0);
    expect_tenant(OFFENDER, "DRING_SIZE", RING);
    expect_tenant(OFFENDER, "DRING_BASE_LO", 32'(list.tenants[list.find_tenant(OFFENDER)].dring) & 32'hFFFF_FFC0);
    expect_tenant(OFFENDER, "CRING_SIZE", list.tenants[list.find_tenant(OFFENDER)].cring_size);
    check_counter(OFFENDER, "JOBS_LO", 4);
    check_counter(OFFENDER, "ERRORS_LO", 5);
    wait_cycles(4);
    check(irq[OFFENDER] === 1'b0, "offender irq high after its reset");
    forget_job(job_index(OFFENDER, 4));
    forget_job(job_index(OFFENDER, 5));

    // The others finish; nothing of the offender completes after the reset
    wait_records(4 + others_jobs, others, 2_000_000);
    wait_cycles(2000);
    foreach (completion_aws[entry]) begin
      check(!(completion_aws[entry].tenant == OFFENDER && completion_aws[entry].cycle > reset_cycle),
            $sformatf("completion write of the offender at cycle %0d, after its reset", completion_aws[entry].cycle));
    end
    for (int slot = 0; slot < 4; slot++) begin
      automatic cpl_t got = got_records[job_id_of(job_index(OFFENDER, slot))];
      $display("offender job %0h: status %0d field %0h layer %0d frame %0d", got.job_id, got.status, got.field,
               got.layer, got.frame);
    end
    tail[OFFENDER] = 0;
    check_outcome(others);
    finish("isolation");
  end
endmodule
