// Operands, state, outputs, weights and rings across 16 MB boundaries and 4 KB pages, pnr size
if (1) begin : addr_carry
  localparam string TEST_NAME = "addr_carry";
  `include "addr_carry/addr_carry_body.svh"

  task automatic test_addr_carry();
    run_addr_carry();
  endtask
end
