// Two tenants with projected jobs in flight at once
if (1) begin : two_tenants
  longint first_read[16];
  longint last_read[16];

  // Read activity per tenant window
  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready && list != null) begin
      foreach (list.tenants[index]) begin
        automatic int tenant = list.tenants[index].tenant;
        if (addr_t'(m_axi_araddr) >= list.tenants[index].window_base &&
            addr_t'(m_axi_araddr) <= list.tenants[index].window_limit) begin
          if (first_read[tenant] < 0) first_read[tenant] = cycle;
          last_read[tenant] = cycle;
        end
      end
    end
  end

  task automatic test_two_tenants();
    int a;
    int b;
    foreach (first_read[tenant]) begin
      first_read[tenant] = -1;
      last_read[tenant] = -1;
    end
    watchdog_limit = 4_000_000;
    settings_from_plusargs();
    load_case("two_tenants");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 30;
    reset_block();
    check_identity();
    run_case(2_000_000);

    a = list.tenants[0].tenant;
    b = list.tenants[1].tenant;
    check(first_read[a] >= 0 && first_read[b] >= 0, "both tenants read memory");
    check(first_read[a] < last_read[b] && first_read[b] < last_read[a],
          $sformatf("tenant reads did not overlap (%0d..%0d, %0d..%0d)", first_read[a], last_read[a],
                    first_read[b], last_read[b]));
    finish("two_tenants");
  endtask
end
