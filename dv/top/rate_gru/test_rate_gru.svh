// GRU rows of four groups back to back, bit-exact
if (1) begin : rate_gru
  task automatic test_rate_gru();
    rate_result_t result;
    settings_from_plusargs();
    rate_measure("rate_gru", 0, result);
    check(result.layer.kind == GRU && result.layer.k_x + result.layer.k_h == 4 * LANES,
          "case is not a GRU of four-group rows");
    rate_check("rate_gru", result);
    finish("rate_gru");
  endtask
end
