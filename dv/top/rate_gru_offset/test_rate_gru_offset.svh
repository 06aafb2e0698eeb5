// GRU rows of four groups back to back with every buffer off a 4 KB boundary, from a
// memory that serves reads oldest first, bit-exact
if (1) begin : rate_gru_offset
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_OFFSET = 960;

  function automatic bit off_page(addr_t addr);
    return addr % PAGE_BYTES == PAGE_OFFSET;
  endfunction

  task automatic test_rate_gru_offset();
    rate_result_t result;
    layer_t layer;
    settings_from_plusargs();
    rate_in_order = 1;
    rate_measure("rate_gru_offset", 0, result);
    layer = result.layer;
    check(layer.kind == GRU && layer.k_x + layer.k_h == 4 * LANES, "case is not a GRU of four-group rows");

    // Placement of the rings, the model and every job's regions
    foreach (list.tenants[index]) begin
      check(off_page(list.tenants[index].dring) && off_page(list.tenants[index].cring),
            $sformatf("rings at %h and %h, not %0d bytes past a page", list.tenants[index].dring,
                      list.tenants[index].cring, PAGE_OFFSET));
    end
    check(off_page(layer.gate_wptr) && off_page(layer.gate_bptr),
          $sformatf("weights and biases at %h and %h, not %0d bytes past a page", layer.gate_wptr, layer.gate_bptr,
                    PAGE_OFFSET));
    foreach (list.jobs[index]) begin
      job_t job = model.read_job(list.jobs[index].desc);
      check(off_page(job.model_ptr) && off_page(job.input_ptr) && off_page(job.output_ptr) &&
                off_page(job.state_ptr) && off_page(job.scratch_ptr),
            $sformatf("job %0d has a region that does not start %0d bytes past a page", index, PAGE_OFFSET));
    end

    $display("rate_gru_offset: %.0f cycles per step with every buffer %0d bytes past a 4 KB boundary", result.cycles,
             PAGE_OFFSET);
    rate_check("rate_gru_offset", result);
    finish("rate_gru_offset");
  endtask
end
