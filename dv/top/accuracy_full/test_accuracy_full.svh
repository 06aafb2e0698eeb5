// Accuracy stacks at full size, bit-exact, with the final image kept for the onnxruntime check
if (1) begin : accuracy_full
  task automatic test_accuracy_full();
    watchdog_limit = 200_000_000;
    settings_from_plusargs();
    load_case("accuracy");
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    run_case(100_000_000);
    mem.image.save("accuracy_final.mem");
    finish("accuracy_full");
  endtask
end
