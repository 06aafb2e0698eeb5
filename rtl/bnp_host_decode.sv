// Address decode of the host register pages, registered into the execute stage
module bnp_host_decode
  import bnp_pkg::*;
  import bnp_host_pkg::*;
#(
    localparam int WINDOW_W = $clog2(WINDOWS)
) (
    input logic clk,
    input logic rst_n,

    input logic                   issue_valid,
    input logic                   issue_write,
    input logic [LITE_ADDR_W-1:0] issue_addr,
    input logic [LITE_DATA_W-1:0] issue_wdata,
    input logic [LITE_STRB_W-1:0] issue_wstrb,

    output logic                   exec_valid,
    output logic                   exec_write,
    output reg_e                   exec_reg,
    output logic [   TENANT_W-1:0] exec_tenant,
    output logic [   WINDOW_W-1:0] exec_window,
    output logic                   exec_tenant_page,
    output logic [LITE_ADDR_W-1:0] exec_addr,
    output logic [LITE_DATA_W-1:0] exec_wdata,
    output logic [LITE_STRB_W-1:0] exec_wstrb
);
  localparam int PAGE_W = LITE_ADDR_W - PAGE_4K_SHIFT;

  // Decode
  logic [PAGE_W-1:0] page;
  logic [PAGE_4K_SHIFT-1:0] offset;
  reg_e decode_reg;
  logic [TENANT_W-1:0] decode_tenant;
  logic [WINDOW_W-1:0] decode_window;
  logic decode_tenant_page;

  assign page   = issue_addr[LITE_ADDR_W-1:PAGE_4K_SHIFT];
  assign offset = issue_addr[PAGE_4K_SHIFT-1:0];

  always_comb begin
    decode_reg = R_NONE;
    decode_tenant = '0;
    decode_window = '0;
    decode_tenant_page = 1'b0;
    if (issue_addr[1:0] == 2'b00) begin
      if (page == '0) begin
        if (offset < 12'h040) begin
          case (offset[5:2])
            4'h0: decode_reg = R_ID;
            4'h1: decode_reg = R_CONFIG;
            4'h2: decode_reg = R_STATUS;
            4'h3: decode_reg = R_QUANTUM;
            4'h4, 4'h5: decode_reg = R_COUNTER;
            4'h6: decode_reg = R_ENABLE;
            4'h7: decode_reg = R_DRAIN;
            4'h8: decode_reg = R_ABORT;
            4'h9: decode_reg = R_RESET;
            4'hA: decode_reg = R_DRAINED;
            4'hB: decode_reg = R_HALTED;
            4'hC: decode_reg = R_IN_RESET;
            4'hD: decode_reg = R_ENGINES;
            default: decode_reg = R_NONE;
          endcase
        end else if (offset < 12'h080) begin
          decode_reg = R_WEIGHT;
          decode_tenant = offset[5:2];
        end else if (offset < 12'h100) begin
          decode_reg = offset[2] ? R_BUCKET_DEPTH : R_BUCKET_RATE;
          decode_tenant = offset[6:3];
        end else if (offset < 12'h500) begin
          // Window blocks start at 0x100, four 64-byte blocks past a tenant's index
          decode_tenant = offset[9:6] - TENANT_W'(4);
          decode_window = offset[5:4];
          case (offset[3:2])
            2'd0: decode_reg = R_WIN_BASE_LO;
            2'd1: decode_reg = R_WIN_BASE_HI;
            2'd2: decode_reg = R_WIN_LIMIT_LO;
            default: decode_reg = R_WIN_LIMIT_HI;
          endcase
        end
      end else if (!page[PAGE_W-1] || page[PAGE_W-2:0] == '0) begin
        decode_tenant_page = 1'b1;
        decode_tenant = page[TENANT_W-1:0] - 1'b1;
        case (offset)
          12'h000: decode_reg = R_DRING_BASE_LO;
          12'h004: decode_reg = R_DRING_BASE_HI;
          12'h008: decode_reg = R_DRING_SIZE;
          12'h00C: decode_reg = R_DRING_HEAD;
          12'h010: decode_reg = R_DRING_TAIL;
          12'h020: decode_reg = R_CRING_BASE_LO;
          12'h024: decode_reg = R_CRING_BASE_HI;
          12'h028: decode_reg = R_CRING_SIZE;
          12'h02C: decode_reg = R_CRING_PROD;
          12'h030: decode_reg = R_CRING_CONS;
          12'h040: decode_reg = R_INT_STATUS;
          12'h044: decode_reg = R_INT_ENABLE;
          12'h048: decode_reg = R_ERR_STATUS;
          default: begin
            if (offset >= 12'h050 && offset < 12'h080) begin
              decode_reg = R_COUNTER;
            end
          end
        endcase
      end
    end
  end

  // Execute stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_valid <= 1'b0;
    end else begin
      exec_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      exec_write <= issue_write;
      exec_reg <= decode_reg;
      exec_tenant <= decode_tenant;
      exec_window <= decode_window;
      exec_tenant_page <= decode_tenant_page;
      exec_addr <= issue_addr;
      exec_wdata <= issue_wdata;
      exec_wstrb <= issue_wstrb;
    end
  end

endmodule
