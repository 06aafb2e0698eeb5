// Directed format and shape cases at the pnr size
module tb_formats;
  localparam string TEST_NAME = "formats";
  `include "formats_body.svh"
endmodule
