// Tenant reset with its write responses held, beside a tenant that runs throughout, pnr build
if (1) begin : reset_writes
  `include "bnp_corner_bench.svh"

  // Tenant reset while its write responses are held
  task automatic reset_writes();
    logic [15:0] both = (16'h1 << RESET_SUBJECT) | (16'h1 << RESET_NEIGHBOUR);
    int info = list.find_tenant(RESET_SUBJECT);
    int writes_start;
    int held;
    longint start;
    longint reset_cycle;
    longint release_cycle;
    longint clear_cycle;
    longint last_b;
    logic [31:0] value;

    begin_case("reset_writes", both);
    for (int slot = 0; slot < 4; slot++) expect_plain(job_index(RESET_NEIGHBOUR, slot));
    mem.hold_first = list.tenants[info].window_base;
    mem.hold_last = list.tenants[info].window_limit;
    mem.hold_writes = 1;
    writes_start = writes_issued.size();
    ring_doorbell(RESET_NEIGHBOUR, 4);
    ring_doorbell(RESET_SUBJECT, 2);

    // Writes of the subject pile up behind the held responses
    start = cycle;
    while (writes_open[RESET_SUBJECT] < 4 && cycle - start < 400_000) @(negedge clk);
    wait_cycles(1000);
    held = writes_open[RESET_SUBJECT];
    check(held >= 4, $sformatf("%s: only %0d writes of the subject open", case_name, held));
    lite.reg_write(regs("RESET"), 32'h1 << RESET_SUBJECT);
    reset_cycle = cycle;
    $display("%s: RESET write accepted at %0d and answered at %0d", case_name, lite.last_write_cycle, reset_cycle);
    lite.reg_read(regs("IN_RESET"), value);
    check(value[RESET_SUBJECT], $sformatf("%s: IN_RESET reads %h right after RESET", case_name, value));

    // The reset waits for the held responses
    wait_cycles(5000);
    lite.reg_read(regs("IN_RESET"), value);
    $display("%s: %0d writes open at the reset, %0d still open 5,000 cycles later", case_name, held,
             writes_open[RESET_SUBJECT]);
    check(value[RESET_SUBJECT], $sformatf("%s: IN_RESET cleared with %0d writes held", case_name,
                                          writes_open[RESET_SUBJECT]));
    check(writes_open[RESET_SUBJECT] > 0, $sformatf("%s: no write open while responses are held", case_name));
    mem.hold_writes = 0;
    release_cycle = cycle;
    clear_cycle = -1;
    do begin
      lite.reg_read(regs("IN_RESET"), value);
      if (!value[RESET_SUBJECT]) clear_cycle = cycle;
      else if (cycle - release_cycle > 100_000) break;
    end while (value[RESET_SUBJECT]);
    check(clear_cycle >= 0, $sformatf("%s: IN_RESET still set 100,000 cycles after the release", case_name));
    check(bursts_open(RESET_SUBJECT) == 0, $sformatf("%s: IN_RESET cleared with %0d reads and %0d writes open",
                                                     case_name, reads_open[RESET_SUBJECT], writes_open[RESET_SUBJECT]));
    last_b = -1;
    foreach (write_log[index]) begin
      if (write_log[index].tenant == RESET_SUBJECT && write_log[index].b_cycle > last_b) last_b = write_log[index].b_cycle;
    end
    $display("%s: reset at %0d, responses released at %0d, last response at %0d, IN_RESET clear by %0d", case_name,
             reset_cycle, release_cycle, last_b, clear_cycle);
    check(last_b >= release_cycle, $sformatf("%s: no held response returned after the release", case_name));
    check(clear_cycle > last_b, $sformatf("%s: IN_RESET clear by %0d, before the last response at %0d", case_name,
                                          clear_cycle, last_b));

    // No write of the subject after the reset
    for (int index = writes_start; index < writes_issued.size(); index++) begin
      if (tenant_of(writes_issued[index].first) == RESET_SUBJECT) begin
        check(writes_issued[index].cycle <= reset_cycle,
              $sformatf("%s: write of the subject at %h issued at %0d, after the reset at %0d, %0d of %0d beats strobed",
                        case_name, writes_issued[index].first, writes_issued[index].cycle, reset_cycle,
                        writes_issued[index].strobed,
                        int'((writes_issued[index].last - writes_issued[index].first + 1) / 64)));
      end
    end
    foreach (completion_aws[index]) begin
      check(!(completion_aws[index].tenant == RESET_SUBJECT && completion_aws[index].cycle > reset_cycle),
            $sformatf("%s: completion of the subject written after its reset", case_name));
    end
    expect_tenant(RESET_SUBJECT, "DRING_HEAD", 0);
    expect_tenant(RESET_SUBJECT, "CRING_PROD", 0);
    check_counter(RESET_SUBJECT, "JOBS_LO", 0);
    forget_job(job_index(RESET_SUBJECT, 0));
    forget_job(job_index(RESET_SUBJECT, 1));

    // The neighbour is bit-exact against the model, which never saw the subject
    await_tenant_records(RESET_NEIGHBOUR, 4, 1_000_000);
    check_case(both, 16'h1 << RESET_NEIGHBOUR);
    end_case();
  endtask


  task automatic test_reset_writes();
    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("corner");
    reset_writes();
    finish("reset_writes");
  endtask
end
