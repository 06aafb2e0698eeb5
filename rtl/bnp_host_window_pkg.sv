// Window register map as the host checkers model it: which addresses are window
// registers, whose they are, and what a write under WSTRB makes of a window
package bnp_host_window_pkg;
  import bnp_pkg::*;

  typedef struct packed {
    logic [LITE_ADDR_W-1:0] addr;
    logic [LITE_DATA_W-1:0] data;
    logic [LITE_STRB_W-1:0] strb;
  } write_t;

  typedef enum logic [1:0] {
    BASE_LO,
    BASE_HI,
    LIMIT_LO,
    LIMIT_HI
  } field_e;

  function automatic logic is_window(input logic [LITE_ADDR_W-1:0] addr);
    return (addr[LITE_ADDR_W-1:PAGE_4K_SHIFT] == '0) && (addr[1:0] == 2'b00) &&
        (addr[11:0] >= 12'h100) && (addr[11:0] < 12'h500);
  endfunction

  // The 16-tenant map is folded onto the tenants of the build, as the tenant field of
  // the decode is TENANT_W bits wide. At full size this is the map itself.
  function automatic logic [TENANT_W-1:0] tenant_of(input logic [5:0] block);
    return TENANT_W'(block - 6'h04);
  endfunction

  function automatic logic [31:0] read_view(input window_t current, input field_e field);
    case (field)
      BASE_LO:  return {current.base[31:6], 6'h00};
      BASE_HI:  return {24'd0, current.base[39:32]};
      LIMIT_LO: return {current.limit[31:6], 6'h3F};
      default:  return {14'd0, current.wr_en, current.rd_en, 8'd0, current.limit[39:32]};
    endcase
  endfunction

  function automatic window_t written(input window_t current, input write_t access);
    field_e field;
    logic [31:0] mask;
    logic [31:0] merged;
    window_t next;
    field = field_e'(access.addr[3:2]);
    for (int b = 0; b < LITE_STRB_W; b++) begin
      mask[8*b+:8] = {8{access.strb[b]}};
    end
    merged = (read_view(current, field) & ~mask) | (access.data & mask);
    next   = current;
    case (field)
      BASE_LO:  next.base[31:6] = merged[31:6];
      BASE_HI:  next.base[39:32] = merged[7:0];
      LIMIT_LO: next.limit[31:6] = merged[31:6];
      default: begin
        next.limit[39:32] = merged[7:0];
        next.rd_en = merged[16];
        next.wr_en = merged[17];
      end
    endcase
    return next;
  endfunction

endpackage
