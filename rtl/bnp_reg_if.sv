// Register access forwarded by the host interface; one response per request
interface bnp_reg_if;
  import bnp_pkg::*;

  logic req_valid;
  logic req_write;
  logic [LITE_ADDR_W-1:0] req_addr;
  logic [LITE_DATA_W-1:0] req_wdata;
  logic [LITE_STRB_W-1:0] req_wstrb;

  logic resp_valid;
  logic [LITE_DATA_W-1:0] resp_rdata;
  logic resp_err;

  modport host(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      output req_wstrb,
      input resp_valid,
      input resp_rdata,
      input resp_err
  );
  modport target(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_wstrb,
      output resp_valid,
      output resp_rdata,
      output resp_err
  );
endinterface
