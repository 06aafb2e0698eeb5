// Descriptor, bias, state-write and completion requests held off by the DMA, pnr build
if (1) begin : client_stalls
  localparam string TEST_NAME = "client_stalls";
  `include "client_stalls/client_stalls_body.svh"

  task automatic test_client_stalls();
    run_client_stalls();
  endtask
end
