// Operands, state, outputs, weights and rings across 16 MB boundaries and 4 KB pages, full size
if (1) begin : addr_carry_full
  localparam string TEST_NAME = "addr_carry_full";
  `include "addr_carry/addr_carry_body.svh"

  task automatic test_addr_carry_full();
    run_addr_carry();
  endtask
end
