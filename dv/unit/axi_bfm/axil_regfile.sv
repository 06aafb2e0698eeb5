// Small AXI4-Lite register file answering the master under test
module axil_regfile (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [16:0] awaddr,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 1:0] bresp,
    input  logic        arvalid,
    output logic        arready,
    input  logic [16:0] araddr,
    output logic        rvalid,
    input  logic        rready,
    output logic [31:0] rdata,
    output logic [ 1:0] rresp
);
  int stall_pct = 40;
  logic [31:0] registers[16];
  logic aw_taken;
  logic w_taken;
  logic [16:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strobe;

  function automatic bit decoded(logic [16:0] addr);
    return addr < 17'h40 && addr[1:0] == 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      arready <= 0;
      rvalid <= 0;
      aw_taken <= 0;
      w_taken <= 0;
      foreach (registers[index]) registers[index] <= '0;
    end else begin
      // Address and data are taken independently
      if (awvalid && awready) begin
        aw_taken <= 1;
        write_addr <= awaddr;
      end
      if (wvalid && wready) begin
        w_taken <= 1;
        write_data <= wdata;
        write_strobe <= wstrb;
      end
      awready <= !aw_taken && !(awvalid && awready) && !bvalid && $urandom_range(99) >= stall_pct;
      wready <= !w_taken && !(wvalid && wready) && !bvalid && $urandom_range(99) >= stall_pct;
      if (aw_taken && w_taken && !bvalid) begin
        if (decoded(write_addr)) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (write_strobe[lane]) registers[write_addr[5:2]][8*lane+:8] <= write_data[8*lane+:8];
          end
        end
        bvalid <= 1;
        bresp <= decoded(write_addr) ? 2'b00 : 2'b10;
        aw_taken <= 0;
        w_taken <= 0;
      end else if (bvalid && bready) begin
        bvalid <= 0;
      end
      if (arvalid && arready) begin
        rvalid <= 1;
        rdata <= decoded(araddr) ? registers[araddr[5:2]] : '0;
        rresp <= decoded(araddr) ? 2'b00 : 2'b10;
        arready <= 0;
      end else begin
        if (rvalid && rready) rvalid <= 0;
        arready <= !rvalid && !arready && $urandom_range(99) >= stall_pct;
      end
    end
  end
endmodule
