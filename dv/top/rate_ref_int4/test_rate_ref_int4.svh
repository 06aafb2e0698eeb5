// Reference steps with INT4 gate and projection matrices back to back, bit-exact
if (1) begin : rate_ref_int4
  localparam longint TARGET = 39_000;
  localparam longint REFERENCE_CHARGE = 36_864;

  task automatic test_rate_ref_int4();
    rate_result_t result;
    settings_from_plusargs();
    rate_measure("rate_ref_int4", TARGET, result);
    check(result.charge == REFERENCE_CHARGE,
          $sformatf("case charges %0d a step, not the reference step", result.charge));
    rate_check("rate_ref_int4", result);
    finish("rate_ref_int4");
  endtask
end
