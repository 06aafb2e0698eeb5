// DMA read client: request, then beats returned in request order on the client's own ID
interface bnp_dma_rd_if;
  import bnp_pkg::*;

  logic req_valid;
  logic req_ready;
  dma_req_t req;

  logic beat_valid;
  logic [AXI_DATA_W-1:0] beat_data;
  logic beat_last;
  dma_err_e beat_err;

  modport client(
      output req_valid,
      output req,
      input req_ready,
      input beat_valid,
      input beat_data,
      input beat_last,
      input beat_err
  );

  modport dma(
      input req_valid,
      input req,
      output req_ready,
      output beat_valid,
      output beat_data,
      output beat_last,
      output beat_err
  );

  modport monitor(
      input req_valid,
      input req,
      input req_ready,
      input beat_valid,
      input beat_data,
      input beat_last,
      input beat_err
  );
endinterface
