// DMA write client: request, its data beats, and one response per request in order
interface bnp_dma_wr_if;
  import bnp_pkg::*;

  logic req_valid;
  logic req_ready;
  dma_req_t req;

  logic data_valid;
  logic data_ready;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strb;
  logic data_last;

  logic resp_valid;
  dma_err_e resp_err;

  modport client(
      output req_valid,
      output req,
      input req_ready,
      output data_valid,
      input data_ready,
      output data,
      output strb,
      output data_last,
      input resp_valid,
      input resp_err
  );

  modport dma(
      input req_valid,
      input req,
      output req_ready,
      input data_valid,
      output data_ready,
      input data,
      input strb,
      input data_last,
      output resp_valid,
      output resp_err
  );

  modport monitor(
      input req_valid,
      input req,
      input req_ready,
      input data_valid,
      input data_ready,
      input data,
      input strb,
      input data_last,
      input resp_valid,
      input resp_err
  );
endinterface
