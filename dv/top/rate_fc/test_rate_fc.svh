// FC rows of one group back to back, bit-exact
if (1) begin : rate_fc
  task automatic test_rate_fc();
    rate_result_t result;
    settings_from_plusargs();
    rate_measure("rate_fc", 0, result);
    check(result.layer.kind == FC && result.layer.k_x == LANES, "case is not an FC layer of one-group rows");
    rate_check("rate_fc", result);
    finish("rate_fc");
  endtask
end
