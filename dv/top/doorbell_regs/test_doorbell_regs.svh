// Register map, doorbell and consumer checks, interrupts and counters, pnr build
if (1) begin : doorbell_regs
  localparam int TENANT = 1;
  localparam int RING = 4;

  typedef struct {
    int unsigned addr;
    logic [31:0] reset_value;
    logic [31:0] mask;
    string name;
  } rw_reg_t;

  rw_reg_t rw_regs[$];
  string counter_names[$] = '{"ARRAY_CYCLES_LO", "READ_BYTES_LO", "WRITE_BYTES_LO", "JOBS_LO", "ERRORS_LO", "DENIALS_LO"};
  string counter_high_names[$] = '{"ARRAY_CYCLES_HI", "READ_BYTES_HI", "WRITE_BYTES_HI", "JOBS_HI", "ERRORS_HI", "DENIALS_HI"};
  longint release_cycle;

  function automatic void add_rw(int unsigned addr, logic [31:0] reset_value, logic [31:0] mask, string name);
    rw_reg_t entry;
    entry.addr = addr;
    entry.reset_value = reset_value;
    entry.mask = mask;
    entry.name = name;
    rw_regs.push_back(entry);
  endfunction

  // Every read-write register with its reset value and writable bits
  function automatic void build_rw_list();
    add_rw(regs("QUANTUM"), 32'd36_864, 32'h00FF_FFFF, "QUANTUM");
    add_rw(regs("TENANT_ENABLE"), 0, 32'h0000_FFFF, "TENANT_ENABLE");
    for (int tenant = 0; tenant < 16; tenant++) begin
      add_rw(regs("WEIGHT", tenant), 0, 32'hFFFF_00FF, $sformatf("WEIGHT[%0d]", tenant));
      add_rw(regs("BUCKET_RATE", tenant), 0, 32'h8000_FFFF, $sformatf("BUCKET_RATE[%0d]", tenant));
      add_rw(regs("BUCKET_DEPTH", tenant), 0, 32'hFFFF_FFFF, $sformatf("BUCKET_DEPTH[%0d]", tenant));
      for (int window = 0; window < 4; window++) begin
        add_rw(regs("WIN_BASE_LO", tenant, window), 0, 32'hFFFF_FFC0, $sformatf("WIN_BASE_LO[%0d][%0d]", tenant, window));
        add_rw(regs("WIN_BASE_HI", tenant, window), 0, 32'h0000_00FF, $sformatf("WIN_BASE_HI[%0d][%0d]", tenant, window));
        add_rw(regs("WIN_LIMIT_LO", tenant, window), 32'h3F, 32'hFFFF_FFC0,
               $sformatf("WIN_LIMIT_LO[%0d][%0d]", tenant, window));
        add_rw(regs("WIN_LIMIT_HI", tenant, window), 0, 32'h0003_00FF,
               $sformatf("WIN_LIMIT_HI[%0d][%0d]", tenant, window));
      end
      add_rw(tenant_reg(tenant, "DRING_BASE_LO"), 0, 32'hFFFF_FFC0, $sformatf("DRING_BASE_LO of %0d", tenant));
      add_rw(tenant_reg(tenant, "DRING_BASE_HI"), 0, 32'h0000_00FF, $sformatf("DRING_BASE_HI of %0d", tenant));
      add_rw(tenant_reg(tenant, "DRING_SIZE"), 0, 32'h0000_FFFF, $sformatf("DRING_SIZE of %0d", tenant));
      add_rw(tenant_reg(tenant, "CRING_BASE_LO"), 0, 32'hFFFF_FFC0, $sformatf("CRING_BASE_LO of %0d", tenant));
      add_rw(tenant_reg(tenant, "CRING_BASE_HI"), 0, 32'h0000_00FF, $sformatf("CRING_BASE_HI of %0d", tenant));
      add_rw(tenant_reg(tenant, "CRING_SIZE"), 0, 32'h0000_FFFF, $sformatf("CRING_SIZE of %0d", tenant));
      add_rw(tenant_reg(tenant, "INT_ENABLE"), 0, 32'h0000_0003, $sformatf("INT_ENABLE of %0d", tenant));
    end
  endfunction

  task automatic expect_reg(int unsigned addr, logic [31:0] want, string what);
    logic [31:0] value;
    logic [1:0] resp;
    lite.read(17'(addr), value, resp);
    check(resp == 0 && value == want, $sformatf("%s: reads %h response %0d, expected %h", what, value, resp, want));
  endtask

  task automatic write_ok(int unsigned addr, logic [31:0] data, string what, logic [3:0] strobe = 4'hF);
    logic [1:0] resp;
    lite.write(17'(addr), data, resp, strobe);
    check(resp == 0, $sformatf("%s: write answered %0d", what, resp));
  endtask

  // Reset values and access types of the whole map
  task automatic check_map();
    int unsigned read_only[$];
    string read_only_names[$];
    logic [31:0] read_only_values[$];

    foreach (rw_regs[index]) expect_reg(rw_regs[index].addr, rw_regs[index].reset_value, {rw_regs[index].name, " reset"});

    read_only = '{regs("ID"), regs("CONFIG"), regs("DRAINED"), regs("HALTED"), regs("IN_RESET"), regs("RESET"), regs("ENGINES")};
    read_only_names = '{"ID", "CONFIG", "DRAINED", "HALTED", "IN_RESET", "RESET", "ENGINES"};
    read_only_values = '{regs("ID_VALUE"), config_value(), 32'h0, 32'h0, 32'h0, 32'h0, regs("ENGINES_VALUE")};
    for (int tenant = 0; tenant < 16; tenant++) begin
      read_only.push_back(tenant_reg(tenant, "DRING_HEAD"));
      read_only_names.push_back($sformatf("DRING_HEAD of %0d", tenant));
      read_only_values.push_back(0);
      read_only.push_back(tenant_reg(tenant, "CRING_PROD"));
      read_only_names.push_back($sformatf("CRING_PROD of %0d", tenant));
      read_only_values.push_back(0);
      foreach (counter_names[index]) begin
        read_only.push_back(tenant_reg(tenant, counter_names[index]));
        read_only_names.push_back($sformatf("%s of %0d", counter_names[index], tenant));
        read_only_values.push_back(0);
        read_only.push_back(tenant_reg(tenant, counter_high_names[index]));
        read_only_names.push_back($sformatf("%s of %0d", counter_high_names[index], tenant));
        read_only_values.push_back(0);
      end
      expect_reg(tenant_reg(tenant, "DRING_TAIL"), 0, $sformatf("DRING_TAIL of %0d reset", tenant));
      expect_reg(tenant_reg(tenant, "CRING_CONS"), 0, $sformatf("CRING_CONS of %0d reset", tenant));
      expect_reg(tenant_reg(tenant, "INT_STATUS"), 0, $sformatf("INT_STATUS of %0d reset", tenant));
      expect_reg(tenant_reg(tenant, "ERR_STATUS"), 0, $sformatf("ERR_STATUS of %0d reset", tenant));
    end

    // Read-only registers keep their value and answer OKAY. RESET is write-one-to-set, so only
    // zero is written to it here.
    foreach (read_only[index]) begin
      expect_reg(read_only[index], read_only_values[index], {read_only_names[index], " reset"});
      if (read_only_names[index] != "RESET") begin
        write_ok(read_only[index], 32'hFFFF_FFFF, read_only_names[index]);
        expect_reg(read_only[index], read_only_values[index], {read_only_names[index], " after a write"});
      end
    end
    write_ok(regs("RESET"), 0, "RESET zero");
    expect_reg(regs("IN_RESET"), 0, "IN_RESET after writing zero to RESET");

    // Writable bits, byte strobes, and back to the reset value
    foreach (rw_regs[index]) begin
      logic [31:0] pattern = 32'(stimulus.next());
      write_ok(rw_regs[index].addr, 32'hFFFF_FFFF, rw_regs[index].name);
      expect_reg(rw_regs[index].addr, rw_regs[index].mask | (rw_regs[index].reset_value & ~rw_regs[index].mask),
                 {rw_regs[index].name, " all ones"});
      write_ok(rw_regs[index].addr, pattern, rw_regs[index].name);
      expect_reg(rw_regs[index].addr, (pattern & rw_regs[index].mask) | (rw_regs[index].reset_value & ~rw_regs[index].mask),
                 {rw_regs[index].name, " pattern"});
      write_ok(rw_regs[index].addr, ~pattern, rw_regs[index].name, 4'b0101);
      expect_reg(rw_regs[index].addr,
                 (((~pattern & 32'h00FF_00FF) | (pattern & 32'hFF00_FF00)) & rw_regs[index].mask) |
                     (rw_regs[index].reset_value & ~rw_regs[index].mask), {rw_regs[index].name, " strobes 0101"});
      write_ok(rw_regs[index].addr, rw_regs[index].reset_value, rw_regs[index].name);
    end

    // Drain and abort of idle tenants
    write_ok(regs("DRAIN"), 32'hFFFF_FFFF, "DRAIN");
    expect_reg(regs("DRAIN"), 32'h0000_FFFF, "DRAIN all ones");
    wait_cycles(50);
    expect_reg(regs("DRAINED"), 32'h0000_FFFF, "DRAINED of idle tenants");
    write_ok(regs("DRAIN"), 0, "DRAIN");
    wait_cycles(50);
    expect_reg(regs("DRAINED"), 0, "DRAINED after DRAIN cleared");
    write_ok(regs("ABORT"), 32'h0000_A5A5, "ABORT");
    expect_reg(regs("ABORT"), 32'h0000_A5A5, "ABORT pattern");
    wait_cycles(50);
    expect_reg(regs("HALTED"), 32'h0000_A5A5, "HALTED of idle aborted tenants");
    write_ok(regs("ABORT"), 0, "ABORT");
    wait_cycles(50);
    expect_reg(regs("HALTED"), 0, "HALTED after ABORT cleared");
  endtask

  // Addresses that no table lists, and aliases of listed ones above the map
  task automatic check_unmapped();
    int unsigned global_holes[$] = '{32'h038, 32'h03C, 32'h500, 32'h7F0, 32'hFFC, 32'h002, 32'h041};
    int unsigned page_holes[$] = '{32'h014, 32'h018, 32'h01C, 32'h034, 32'h038, 32'h03C, 32'h04C, 32'h080, 32'h400,
                                   32'hFFC, 32'h00E};
    int unsigned above[$] = '{32'h11000, 32'h11040, 32'h18000, 32'h1F018, 32'h1FFFC};
    foreach (global_holes[index]) begin
      expect_slverr_read(global_holes[index], "global hole");
      expect_slverr_write(global_holes[index], 32'hFFFF_FFFF, "global hole");
    end
    foreach (page_holes[index]) begin
      expect_slverr_read(regs("TENANT_PAGE", 3) + page_holes[index], "page hole");
      expect_slverr_write(regs("TENANT_PAGE", 3) + page_holes[index], 32'hFFFF_FFFF, "page hole");
    end
    foreach (above[index]) begin
      expect_slverr_read(above[index], "above the map");
      expect_slverr_write(above[index], 32'hFFFF_FFC0, "above the map");
    end
    expect_reg(tenant_reg(0, "DRING_BASE_LO"), 0, "DRING_BASE_LO of 0 after a write at 0x11000");
    expect_reg(tenant_reg(0, "INT_STATUS"), 0, "INT_STATUS of 0 after a write at 0x11040");
    expect_reg(tenant_reg(7, "DRING_BASE_LO"), 0, "DRING_BASE_LO of 7 after a write at 0x18000");
    expect_reg(regs("WEIGHT", 0), 0, "WEIGHT[0] after writes to holes");
    expect_reg(regs("TENANT_ENABLE"), 0, "TENANT_ENABLE after writes to holes");
  endtask

  // A write and a read open together in every order of AW, W and AR, on the same register, on
  // another register and on holes. The write counts as accepted with the later of AW and W. A
  // read accepted before that reads the old value, and one accepted in that cycle or after it
  // reads the new value and is answered after the write.
  task automatic check_overlap();
    int delays[$] = '{0, 2, 4, 2, 0, 4, 3, 5, 0, 0, 4, 2, 4, 0, 2, 0, 0, 0, 0, 2, 2, 1, 0, 3};
    rw_reg_t targets[$];
    int unsigned hole = regs("TENANT_PAGE", 3) + 32'h034;
    longint violations = lite.protocol_errors;
    int reads_first = 0;
    int reads_last = 0;
    int reads_with = 0;
    foreach (rw_regs[index]) begin
      if (rw_regs[index].name inside {"QUANTUM", "WEIGHT[5]", "BUCKET_DEPTH[2]", "WIN_BASE_LO[3][1]", "CRING_SIZE of 9"}) begin
        targets.push_back(rw_regs[index]);
      end
    end
    check(targets.size() == 5, $sformatf("%0d registers for the overlapped accesses", targets.size()));

    foreach (targets[target]) begin
      logic [31:0] now = targets[target].reset_value;
      for (int order = 0; order < delays.size() / 3; order++) begin
        logic [31:0] pattern = 32'(stimulus.next());
        logic [31:0] next = (pattern & targets[target].mask) | (targets[target].reset_value & ~targets[target].mask);
        logic [31:0] value;
        logic [1:0] write_resp;
        logic [1:0] read_resp;
        int write_taken;
        int read_taken;
        string what = $sformatf("%s with AW, W, AR after %0d, %0d, %0d", targets[target].name, delays[3*order],
                                delays[3*order+1], delays[3*order+2]);

        // Same register
        lite.write_read(17'(targets[target].addr), pattern, 4'hF, 17'(targets[target].addr), delays[3*order],
                        delays[3*order+1], delays[3*order+2], write_resp, value, read_resp, write_taken, read_taken);
        check(write_resp == 0 && read_resp == 0, $sformatf("%s: responses %0d and %0d", what, write_resp, read_resp));
        if (read_taken < write_taken) begin
          reads_first++;
          check(value == now, $sformatf("%s: read first reads %h, expected %h", what, value, now));
        end else if (read_taken > write_taken) begin
          reads_last++;
          check(value == next, $sformatf("%s: read last reads %h, expected %h", what, value, next));
        end else begin
          reads_with++;
          check(value == next, $sformatf("%s: read with the write reads %h, expected %h", what, value, next));
          check(lite.write_answered_first, $sformatf("%s: read with the write answered before it", what));
        end
        now = next;

        // Another register, then a hole on either side
        lite.write_read(17'(targets[target].addr), ~pattern, 4'hF, 17'(regs("ID")), delays[3*order+2],
                        delays[3*order], delays[3*order+1], write_resp, value, read_resp, write_taken, read_taken);
        check(write_resp == 0 && read_resp == 0 && value == regs("ID_VALUE"),
              $sformatf("%s, read of ID: responses %0d and %0d, read %h", what, write_resp, read_resp, value));
        now = (~pattern & targets[target].mask) | (targets[target].reset_value & ~targets[target].mask);
        lite.write_read(17'(hole), pattern, 4'hF, 17'(targets[target].addr), delays[3*order+1], delays[3*order+2],
                        delays[3*order], write_resp, value, read_resp, write_taken, read_taken);
        check(write_resp == 2'b10 && read_resp == 0 && value == now,
              $sformatf("%s, write to a hole: responses %0d and %0d, read %h, expected SLVERR, OKAY and %h", what,
                        write_resp, read_resp, value, now));
        lite.write_read(17'(targets[target].addr), pattern, 4'hF, 17'(hole), delays[3*order], delays[3*order+1],
                        delays[3*order+2], write_resp, value, read_resp, write_taken, read_taken);
        check(write_resp == 0 && read_resp == 2'b10 && value == 0,
              $sformatf("%s, read of a hole: responses %0d and %0d, read %h, expected OKAY, SLVERR and 0", what,
                        write_resp, read_resp, value));
        now = next;
      end
      write_ok(targets[target].addr, targets[target].reset_value, targets[target].name);
    end
    check(lite.protocol_errors == violations, $sformatf("%0d responses of overlapped accesses out of order",
                                                        lite.protocol_errors - violations));
    check(reads_first != 0 && reads_last != 0 && reads_with != 0,
          $sformatf("overlapped accesses: %0d reads taken before the write, %0d after and %0d with it", reads_first,
                    reads_last, reads_with));
    $display("doorbell_regs: overlapped accesses with %0d reads taken before, %0d after and %0d with the write",
             reads_first, reads_last, reads_with);
  endtask

  task automatic expect_errors(logic [31:0] err_status, longint errors_count, string what);
    logic [31:0] value;
    read_tenant(TENANT, "ERR_STATUS", value);
    check(value == err_status, $sformatf("%s: ERR_STATUS reads %h, expected %h", what, value, err_status));
    check_counter(TENANT, "ERRORS_LO", errors_count);
  endtask

  // A dropped write must raise ERR and the interrupt, which W1C then clears
  task automatic expect_err_irq(string what);
    logic [31:0] value;
    read_tenant(TENANT, "INT_STATUS", value);
    check(value[1] == 1'b1, $sformatf("%s: INT_STATUS reads %h", what, value));
    wait_cycles(4);
    check(irq[TENANT] === 1'b1, $sformatf("%s: irq low", what));
    write_ok(tenant_reg(TENANT, "INT_STATUS"), regs("INT_ERR"), "INT_STATUS");
    wait_cycles(4);
    check(irq[TENANT] === 1'b0, $sformatf("%s: irq still high after INT_STATUS cleared", what));
    read_tenant(TENANT, "INT_STATUS", value);
    check(value == 0, $sformatf("%s: INT_STATUS reads %h after W1C", what, value));
  endtask

  task automatic wait_producer(int want, longint limit);
    logic [31:0] value;
    longint start = cycle;
    do begin
      read_tenant(TENANT, "CRING_PROD", value);
      if (cycle - start > limit) $fatal(1, "CRING_PROD stuck at %0d, waiting for %0d", value, want);
    end while (value != 32'(want));
  endtask

  task automatic test_doorbell_regs();
    logic [31:0] value;
    logic [31:0] high;
    logic [1:0] resp;
    int info;
    longint errors_count = 0;
    longint reference_cycle;
    watchdog_limit = 2_000_000;
    settings_from_plusargs();
    load_case("doorbell_regs");
    mem.latency_min = 1;
    mem.latency_max = 200;
    mem.backpressure_pct = 20;
    build_rw_list();
    info = list.find_tenant(TENANT);
    list.tenants[info].dring_size = RING;
    list.tenants[info].cring_size = RING;

    // First cycle after reset
    reset_block();
    release_cycle = cycle;
    lite.write(17'(regs("QUANTUM")), 32'd4096, resp, 4'hF, 1);
    check(resp == 0, $sformatf("first write after reset answered %0d", resp));
    lite.read(17'(regs("QUANTUM")), value, resp, 1);
    check(resp == 0 && value == 32'd4096, $sformatf("first read after reset: %h response %0d", value, resp));
    lite.reg_read(regs("STATUS"), value);
    check(value == regs("STATUS_IDLE"), $sformatf("STATUS after a reset with axi_rst_n reads %h", value));
    lite.reg_write(regs("QUANTUM"), regs("QUANTUM_RESET"));

    check_identity();
    check_map();
    check_unmapped();
    check_overlap();

    // Still idle a quiet period later
    wait_cycles(4200);
    lite.reg_read(regs("STATUS"), value);
    check(value == regs("STATUS_IDLE"), $sformatf("STATUS after the quiet period reads %h", value));
    lite.reg_write(regs("STATUS"), 32'hFFFF_FFFF);
    lite.reg_read(regs("STATUS"), value);
    check(value == regs("STATUS_IDLE"), $sformatf("STATUS after a write reads %h", value));

    // Free-running cycle count and its high-word snapshot
    lite.reg_read(regs("CYCLES_LO"), value);
    reference_cycle = cycle - release_cycle;
    lite.reg_read(regs("CYCLES_HI"), high);
    check(high == 0, $sformatf("CYCLES_HI reads %h", high));
    check(longint'(value) <= reference_cycle && longint'(value) + 30 >= reference_cycle,
          $sformatf("CYCLES_LO reads %0d about %0d cycles after reset", value, reference_cycle));

    // Three jobs through a four-entry ring
    setup_tenant(list.tenants[info]);
    irq_mon.allowed = 16'h1 << TENANT;
    ring_doorbell(TENANT, 3);
    collect_tenant(TENANT, 3, 200_000);
    for (int slot = 0; slot < 3; slot++) expect_plain(job_index(TENANT, slot));
    expect_tenant(TENANT, "DRING_HEAD", 3);
    expect_tenant(TENANT, "CRING_PROD", 3);
    expect_tenant(TENANT, "CRING_CONS", 3);

    // Doorbells on the wrapped ring with fetching held off
    lite.reg_write(regs("TENANT_ENABLE"), 0);
    place_descriptor(job_index(TENANT, 4), TENANT, 0);
    place_descriptor(job_index(TENANT, 5), TENANT, 1);
    ring_doorbell(TENANT, 1);
    expect_tenant(TENANT, "DRING_TAIL", 1);
    expect_errors(0, errors_count, "doorbell 3 to 1");

    lite.reg_write(tenant_reg(TENANT, "DRING_TAIL"), 3);
    expect_err_status(TENANT, regs("ERR_DB_OVERRUN"));
    errors_count++;
    expect_tenant(TENANT, "DRING_TAIL", 1);
    expect_errors(regs("ERR_DB_OVERRUN"), errors_count, "doorbell 1 to 3 with head 3");
    expect_err_irq("DB_OVERRUN");
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), 32'hFFFF_FFFF);
    expect_errors(0, errors_count, "ERR_STATUS W1C");

    lite.reg_write(tenant_reg(TENANT, "DRING_TAIL"), RING);
    expect_err_status(TENANT, regs("ERR_DB_RANGE"));
    errors_count++;
    expect_tenant(TENANT, "DRING_TAIL", 1);
    expect_errors(regs("ERR_DB_RANGE"), errors_count, "doorbell equal to the size");
    expect_err_irq("DB_RANGE");

    lite.reg_write(tenant_reg(TENANT, "DRING_TAIL"), 0);
    expect_err_status(TENANT, regs("ERR_DB_OVERRUN"));
    errors_count++;
    expect_tenant(TENANT, "DRING_TAIL", 1);
    expect_errors(regs("ERR_DB_RANGE") | regs("ERR_DB_OVERRUN"), errors_count, "doorbell 1 to 0 with head 3");
    expect_err_irq("second DB_OVERRUN");
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), regs("ERR_DB_RANGE"));
    expect_errors(regs("ERR_DB_OVERRUN"), errors_count, "ERR_STATUS W1C of one bit");
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), regs("ERR_DB_OVERRUN"));

    ring_doorbell(TENANT, 2);
    expect_tenant(TENANT, "DRING_TAIL", 2);
    expect_tenant(TENANT, "DRING_HEAD", 3);
    expect_errors(0, errors_count, "doorbell 1 to 2");

    // Consumer index past the size or past the producer
    lite.reg_write(tenant_reg(TENANT, "CRING_CONS"), RING);
    expect_err_status(TENANT, regs("ERR_CONS_RANGE"));
    expect_tenant(TENANT, "CRING_CONS", 3);
    expect_errors(regs("ERR_CONS_RANGE"), errors_count, "CRING_CONS equal to the size");
    expect_err_irq("CONS_RANGE");
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), 32'hFFFF_FFFF);
    lite.reg_write(tenant_reg(TENANT, "CRING_CONS"), 0);
    expect_err_status(TENANT, regs("ERR_CONS_RANGE"));
    expect_tenant(TENANT, "CRING_CONS", 3);
    expect_errors(regs("ERR_CONS_RANGE"), errors_count, "CRING_CONS past the producer");
    expect_err_irq("CONS_RANGE past the producer");
    lite.reg_write(tenant_reg(TENANT, "ERR_STATUS"), 32'hFFFF_FFFF);
    lite.reg_write(tenant_reg(TENANT, "CRING_CONS"), 3);
    expect_errors(0, errors_count, "CRING_CONS unchanged");

    // The held entries run once fetching is back, with the interrupt masked at first
    lite.reg_write(tenant_reg(TENANT, "INT_ENABLE"), 0);
    lite.reg_write(regs("TENANT_ENABLE"), 32'h1 << TENANT);
    wait_producer(1, 300_000);
    wait_cycles(4);
    read_tenant(TENANT, "INT_STATUS", value);
    check(value == regs("INT_CPL"), $sformatf("INT_STATUS reads %h after masked completions", value));
    check(irq[TENANT] === 1'b0, "irq high while INT_ENABLE is zero");
    lite.reg_write(tenant_reg(TENANT, "INT_ENABLE"), regs("INT_CPL"));
    wait_cycles(4);
    check(irq[TENANT] === 1'b1, "irq low with CPL pending and enabled");
    lite.reg_write(tenant_reg(TENANT, "INT_STATUS"), regs("INT_ERR"));
    wait_cycles(4);
    check(irq[TENANT] === 1'b1, "W1C of ERR cleared CPL");

    // Software catches up exactly with the producer after the ring has wrapped. All three
    // records are waited for first, so the producer (2) stays below the old consumer (3)
    // while the consumer write is checked.
    wait_producer(2, 300_000);
    take_records(TENANT);
    expect_tenant(TENANT, "CRING_CONS", 2);
    expect_errors(0, errors_count, "CRING_CONS 3 to 2 with the producer at 2");
    wait_cycles(4);
    lite.reg_write(tenant_reg(TENANT, "INT_ENABLE"), regs("INT_CPL") | regs("INT_ERR"));
    for (int slot = 3; slot < 6; slot++) expect_plain(job_index(TENANT, slot));
    while (got_records.size() < 6) collect_tenant(TENANT, 1, 300_000);
    expect_tenant(TENANT, "DRING_HEAD", 2);
    expect_tenant(TENANT, "CRING_PROD", 2);
    expect_tenant(TENANT, "INT_STATUS", 0);

    // Counters as pairs
    check_counter(TENANT, "JOBS_LO", 6);
    check_counter(TENANT, "ERRORS_LO", errors_count);
    check_counter(TENANT, "DENIALS_LO", 0);
    check_counter(TENANT, "ARRAY_CYCLES_LO", want_charge[TENANT]);
    lite.reg_read(tenant_reg(TENANT, "READ_BYTES_LO"), value);
    lite.reg_read(tenant_reg(TENANT, "READ_BYTES_LO") + 4, high);
    check(value != 0 && high == 0, $sformatf("READ_BYTES reads %h_%h", high, value));
    lite.reg_read(tenant_reg(TENANT, "WRITE_BYTES_LO"), value);
    check(value != 0 && value % 64 == 0, $sformatf("WRITE_BYTES reads %0d", value));

    tail[TENANT] = 2;
    check_outcome('0);
    finish("doorbell_regs");
  endtask
end
