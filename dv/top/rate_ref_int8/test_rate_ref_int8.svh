// Reference steps at INT8 back to back, bit-exact, and what 1,024 live streams need at that rate
if (1) begin : rate_ref_int8
  localparam longint TARGET = 44_000;
  localparam longint REFERENCE_CHARGE = 36_864;
  localparam longint REFERENCE_BEATS = 40_512;

  // 1,024 live streams are 16 batches of 5 layers at 100 frames a second, on a 64-byte port at 400 MHz
  localparam real STEPS_PER_SECOND = 16.0 * 5.0 * 100.0;
  localparam real CYCLES_PER_SECOND = 400.0e6;
  localparam real PORT_BYTES_PER_SECOND = 64.0 * 400.0e6;

  task automatic test_rate_ref_int8();
    rate_result_t result;
    settings_from_plusargs();
    rate_measure("rate_ref_int8", TARGET, result);
    check(result.charge == REFERENCE_CHARGE && result.beats == REFERENCE_BEATS,
          $sformatf("case charges %0d and reads %0d beats a step, not the reference step", result.charge,
                    result.beats));
    $display("rate_ref_int8: 1,024 live streams at %.0f cycles a step need %.1f M of the %.0f M cycles a second",
             result.cycles, result.cycles * STEPS_PER_SECOND / 1.0e6, CYCLES_PER_SECOND / 1.0e6);
    $display("rate_ref_int8: and read %.2f GB/s of the port's %.1f GB/s",
             64.0 * result.bus_beats * STEPS_PER_SECOND / 1.0e9, PORT_BYTES_PER_SECOND / 1.0e9);
    rate_check("rate_ref_int8", result);
    finish("rate_ref_int8");
  endtask
end
