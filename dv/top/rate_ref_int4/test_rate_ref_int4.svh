// Reference steps with INT4 gate and projection matrices back to back, bit-exact
if (1) begin : rate_ref_int4
  localparam longint TARGET = 39_000;
  localparam longint REFERENCE_CHARGE = 36_864;
  localparam longint REFERENCE_BEATS = 28_225;

  task automatic test_rate_ref_int4();
    rate_result_t result;
    settings_from_plusargs();
    rate_measure("rate_ref_int4", TARGET, result);
    check(result.layer.gate_fmt == 1 && result.layer.proj_fmt == 1, "case has an INT8 gate or projection matrix");
    check(result.charge == REFERENCE_CHARGE && result.beats == REFERENCE_BEATS,
          $sformatf("case charges %0d and reads %0d beats a step, not the reference step in INT4", result.charge,
                    result.beats));
    rate_check("rate_ref_int4", result);
    finish("rate_ref_int4");
  endtask
end
