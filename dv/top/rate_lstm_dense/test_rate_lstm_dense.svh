// Dense INT4 LSTM rows of 1,024 columns back to back, bit-exact
if (1) begin : rate_lstm_dense
  task automatic test_rate_lstm_dense();
    rate_result_t result;
    settings_from_plusargs();
    rate_measure("rate_lstm_dense", 0, result);
    check(result.layer.kind == LSTM && result.layer.gate_fmt == 1 && result.layer.k_x == result.layer.width_in &&
              result.layer.k_h == result.layer.cells && result.layer.k_x + result.layer.k_h == 1024,
          "case is not a dense INT4 LSTM of 1,024 columns");
    rate_check("rate_lstm_dense", result);
    finish("rate_lstm_dense");
  endtask
end
