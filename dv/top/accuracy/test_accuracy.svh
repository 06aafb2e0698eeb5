// Accuracy stacks at the pnr size, bit-exact, with the final image kept for the onnxruntime check
if (1) begin : accuracy
  task automatic test_accuracy();
    watchdog_limit = 40_000_000;
    settings_from_plusargs();
    load_case("accuracy");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    run_case(20_000_000);
    mem.image.save("accuracy_final.mem");
    finish("accuracy");
  endtask
end
