// Directed format and shape cases at full size
if (1) begin : formats_full
  localparam string TEST_NAME = "formats_full";
  `include "formats_body.svh"

  task automatic test_formats_full();
    run_formats();
  endtask
end
