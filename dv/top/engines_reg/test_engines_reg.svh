// ENGINES register: its value, and writes to it and to CONFIG that change nothing, pnr build
if (1) begin : engines_reg
  localparam int unsigned ENGINES_OFFSET = 'h034;
  localparam logic [31:0] ENGINES_VALUE = 32'd2;

  // Writes to a read-only register, each answered OKAY
  typedef struct {
    logic [31:0] data;
    logic [3:0] strobe;
  } ro_write_t;

  ro_write_t writes[$] = '{'{32'hFFFF_FFFF, 4'hF}, '{32'h0000_0000, 4'hF}, '{32'h0000_0001, 4'h1},
                           '{32'h0000_0300, 4'h2}, '{32'hA5A5_A5A5, 4'hC}};

  task automatic expect_engines(string what);
    logic [31:0] value;
    logic [1:0] resp;
    lite.read(17'(ENGINES_OFFSET), value, resp);
    check(resp == 2'b00 && value == ENGINES_VALUE, $sformatf("%s: ENGINES reads %h, response %0d", what, value, resp));
  endtask

  // CONFIG keeps the layout and the value of release 1.0
  task automatic check_config_layout();
    logic [31:0] value;
    lite.reg_read(regs("CONFIG"), value);
    check(regs("CONFIG_LANES_SHIFT") == 0 && regs("CONFIG_STREAMS_SHIFT") == 8 && regs("CONFIG_TENANTS_SHIFT") == 16 &&
          regs("CONFIG_MINOR_SHIFT") == 24 && regs("CONFIG_MAJOR_SHIFT") == 28,
          "register header moves a CONFIG field from its release 1.0 place");
    check(value == {4'd1, 4'd0, 8'd16, 8'(STREAMS), 8'(LANES)},
          $sformatf("CONFIG reads %h, release 1.0 gives %h", value, {4'd1, 4'd0, 8'd16, 8'(STREAMS), 8'(LANES)}));
    $display("engines_reg: CONFIG %h, lanes %0d, streams %0d, tenants %0d, release %0d.%0d", value, value[7:0],
             value[15:8], value[23:16], value[31:28], value[27:24]);
  endtask

  // Every register that holds still while the block is idle, by address
  task automatic snapshot(ref logic [31:0] values[int unsigned]);
    string tenant_names[] = '{"DRING_BASE_LO", "DRING_BASE_HI", "DRING_SIZE", "DRING_HEAD", "DRING_TAIL",
                              "CRING_BASE_LO", "CRING_BASE_HI", "CRING_SIZE", "CRING_PROD", "CRING_CONS",
                              "INT_STATUS", "INT_ENABLE", "ERR_STATUS", "ARRAY_CYCLES_LO", "JOBS_LO", "ERRORS_LO",
                              "DENIALS_LO", "READ_BYTES_LO", "WRITE_BYTES_LO"};
    int unsigned addrs[$];
    values.delete();
    addrs.push_back(regs("ID"));
    addrs.push_back(regs("CONFIG"));
    addrs.push_back(regs("STATUS"));
    addrs.push_back(regs("QUANTUM"));
    for (int unsigned offset = 'h018; offset <= ENGINES_OFFSET; offset += 4) addrs.push_back(offset);
    for (int tenant = 0; tenant < 16; tenant++) begin
      addrs.push_back(regs("WEIGHT", tenant));
      addrs.push_back(regs("BUCKET_RATE", tenant));
      addrs.push_back(regs("BUCKET_DEPTH", tenant));
      for (int window = 0; window < 4; window++) begin
        addrs.push_back(regs("WIN_BASE_LO", tenant, window));
        addrs.push_back(regs("WIN_BASE_HI", tenant, window));
        addrs.push_back(regs("WIN_LIMIT_LO", tenant, window));
        addrs.push_back(regs("WIN_LIMIT_HI", tenant, window));
      end
      foreach (tenant_names[index]) addrs.push_back(tenant_reg(tenant, tenant_names[index]));
    end
    foreach (addrs[index]) begin
      logic [31:0] value;
      lite.reg_read(addrs[index], value);
      values[addrs[index]] = value;
    end
  endtask

  task automatic test_engines_reg();
    logic [31:0] value;
    logic [31:0] quantum;
    logic [1:0] resp;
    int unsigned header;
    logic [31:0] earlier[int unsigned];
    logic [31:0] later[int unsigned];
    int mismatches = 0;
    settings_from_plusargs();
    reset_block();

    // The header gives ENGINES at the interface's offset and value
    header = bnp_regs_value("ENGINES", 0, 0);
    check(header == ENGINES_OFFSET, $sformatf("register header places ENGINES at %h", header));
    if (header != 32'hFFFF_FFFF) begin
      check(regs("ENGINES_VALUE") == ENGINES_VALUE, $sformatf("register header gives ENGINES as %0d",
                                                             regs("ENGINES_VALUE")));
    end

    // First access after the reset, then the reset values beside it
    lite.read(17'(ENGINES_OFFSET), value, resp, 1);
    check(resp == 2'b00 && value == ENGINES_VALUE, $sformatf("first read after reset: ENGINES %h, response %0d",
                                                              value, resp));
    check_identity();
    check_config_layout();
    lite.reg_read(regs("QUANTUM"), quantum);
    check(quantum == QUANTUM_RESET, $sformatf("QUANTUM reads %0d after reset", quantum));
    lite.reg_read(regs("IN_RESET"), value);
    check(value == 0, $sformatf("IN_RESET reads %h after reset", value));

    // Settings away from their reset values, so that a write that lands elsewhere shows
    lite.reg_write(regs("QUANTUM"), 32'h00_1234);
    lite.reg_write(regs("DRAIN"), 32'h0000_0120);
    lite.reg_write(regs("WEIGHT", 5), 32'h0040_0004);
    lite.reg_write(regs("WIN_BASE_LO", 5, 2), 32'h1234_5640);
    lite.reg_write(regs("WIN_LIMIT_LO", 5, 2), 32'h2345_67C0);
    lite.reg_write(tenant_reg(5, "DRING_BASE_LO"), 32'h0001_0000);
    lite.reg_write(tenant_reg(5, "INT_ENABLE"), regs("INT_CPL"));
    snapshot(earlier);

    // Writes of every byte lane to ENGINES and CONFIG are ignored without error
    foreach (writes[index]) begin
      lite.write(17'(ENGINES_OFFSET), writes[index].data, resp, writes[index].strobe);
      check(resp == 2'b00, $sformatf("ENGINES write of %h, strobes %b, answered %0d", writes[index].data,
                                     writes[index].strobe, resp));
      expect_engines($sformatf("after write %0d", index));
      lite.write(17'(regs("CONFIG")), writes[index].data, resp, writes[index].strobe);
      check(resp == 2'b00, $sformatf("CONFIG write of %h answered %0d", writes[index].data, resp));
      check_identity();
    end

    // Nothing else moved, and the holes after ENGINES still answer SLVERR
    snapshot(later);
    foreach (earlier[addr]) begin
      if (later[addr] != earlier[addr]) mismatches++;
      check(later[addr] == earlier[addr], $sformatf("register %h reads %h after the ENGINES and CONFIG writes, %h before",
                                                   addr, later[addr], earlier[addr]));
    end
    $display("engines_reg: %0d writes to ENGINES and %0d to CONFIG, %0d registers read before and after, %0d changed",
             writes.size(), writes.size(), earlier.size(), mismatches);
    expect_slverr_read(ENGINES_OFFSET + 4, "hole after ENGINES");
    expect_slverr_read(ENGINES_OFFSET + 8, "second hole after ENGINES");

    // A write and a read of ENGINES opened together read the constant whichever is taken first
    for (int order = 0; order < 3; order++) begin
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      int write_taken;
      int read_taken;
      lite.write_read(17'(ENGINES_OFFSET), 32'hFFFF_FFFF, 4'hF, 17'(ENGINES_OFFSET), order, 2 - order, 1,
                      write_resp, value, read_resp, write_taken, read_taken);
      check(write_resp == 2'b00 && read_resp == 2'b00 && value == ENGINES_VALUE,
            $sformatf("write and read together, order %0d: ENGINES %h, responses %0d and %0d", order, value,
                      write_resp, read_resp));
    end

    // A block reset leaves the constant as it was
    reset_block();
    expect_engines("after a second block reset");
    check_identity();
    check_config_layout();
    finish("engines_reg");
  endtask
end
