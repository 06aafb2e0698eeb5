// Directed format and shape cases at full size
module tb_formats_full;
  localparam string TEST_NAME = "formats_full";
  `include "formats_body.svh"
endmodule
