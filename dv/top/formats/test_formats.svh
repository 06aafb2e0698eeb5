// Directed format and shape cases at the pnr size
if (1) begin : formats
  localparam string TEST_NAME = "formats";
  `include "formats_body.svh"

  task automatic test_formats();
    run_formats();
  endtask
end
