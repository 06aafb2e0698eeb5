// Interrupt monitor
module bnp_irq_mon (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] irq
);
  // A rise outside these tenants is an error
  logic [15:0] allowed = '1;
  longint cycle = 0;
  longint rises[16];
  longint last_rise[16];
  longint errors = 0;
  logic [15:0] previous = '0;
  logic in_reset = 0;

  initial begin
    foreach (rises[tenant]) begin
      rises[tenant] = 0;
      last_rise[tenant] = -1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset <= !rst_n;
    if ($isunknown(irq) && !in_reset) begin
      errors++;
      $error("irq unknown at cycle %0d", cycle);
    end
    if (in_reset && irq !== '0 && !$isunknown(irq)) begin
      errors++;
      $error("irq %h during reset at cycle %0d", irq, cycle);
    end
    for (int tenant = 0; tenant < 16; tenant++) begin
      if (irq[tenant] === 1'b1 && previous[tenant] !== 1'b1) begin
        rises[tenant]++;
        last_rise[tenant] = cycle;
        if (!allowed[tenant]) begin
          errors++;
          $error("irq of tenant %0d rose at cycle %0d", tenant, cycle);
        end
      end
    end
    previous <= irq;
  end

  // Waits for a tenant's line to be high
  task automatic wait_high(input int tenant, input longint limit, output bit seen);
    longint start = cycle;
    seen = 0;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (irq[tenant] === 1'b1) begin
        seen = 1;
        return;
      end
    end
  endtask

  // Waits for any line in the mask to be high
  task automatic wait_any(input logic [15:0] mask, input longint limit, output int tenant);
    longint start = cycle;
    tenant = -1;
    while (cycle - start < limit) begin
      @(posedge clk);
      for (int index = 0; index < 16; index++) begin
        if (mask[index] && irq[index] === 1'b1) begin
          tenant = index;
          return;
        end
      end
    end
  endtask
endmodule
