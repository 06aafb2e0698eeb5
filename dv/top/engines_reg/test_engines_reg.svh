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

  task automatic test_engines_reg();
    logic [31:0] value;
    logic [31:0] quantum;
    logic [1:0] resp;
    int unsigned header;
    settings_from_plusargs();
    reset_block();

    // The header's offset, where it has one, is the interface's
    header = bnp_regs_value("ENGINES", 0, 0);
    if (header == 32'hFFFF_FFFF) begin
      $display("engines_reg: the register header has no ENGINES entry, offset %h taken from the interface",
               ENGINES_OFFSET);
    end else begin
      check(header == ENGINES_OFFSET, $sformatf("register header places ENGINES at %h", header));
      check(regs("ENGINES_VALUE") == ENGINES_VALUE, $sformatf("register header gives ENGINES as %0d",
                                                             regs("ENGINES_VALUE")));
    end

    // First access after the reset, then the reset values beside it
    lite.read(17'(ENGINES_OFFSET), value, resp, 1);
    check(resp == 2'b00 && value == ENGINES_VALUE, $sformatf("first read after reset: ENGINES %h, response %0d",
                                                              value, resp));
    check_identity();
    lite.reg_read(regs("QUANTUM"), quantum);
    check(quantum == QUANTUM_RESET, $sformatf("QUANTUM reads %0d after reset", quantum));
    lite.reg_read(regs("IN_RESET"), value);
    check(value == 0, $sformatf("IN_RESET reads %h after reset", value));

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

    // Nothing else moved: QUANTUM and the tenant control registers from TENANT_ENABLE to
    // IN_RESET keep their reset values, and the holes after ENGINES still answer SLVERR
    lite.reg_read(regs("QUANTUM"), value);
    check(value == quantum, $sformatf("QUANTUM reads %0d after the ENGINES writes", value));
    for (int unsigned offset = 'h018; offset <= 'h030; offset += 4) begin
      lite.reg_read(offset, value);
      check(value == 0, $sformatf("register %h reads %h after the ENGINES writes", offset, value));
    end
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
    finish("engines_reg");
  endtask
end
