// Shapes that the two row engines share unevenly, at the pnr size
if (1) begin : shapes
  localparam string TEST_NAME = "shapes";
  `include "formats_body.svh"

  task automatic test_shapes();
    run_formats();
  endtask
end
