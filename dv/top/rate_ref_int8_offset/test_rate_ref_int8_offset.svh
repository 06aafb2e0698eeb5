// Reference steps at INT8 back to back with every buffer off a 4 KB boundary, bit-exact
if (1) begin : rate_ref_int8_offset
  localparam longint TARGET = 44_000;
  localparam longint REFERENCE_CHARGE = 36_864;
  localparam longint REFERENCE_BEATS = 40_512;
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_OFFSET = 704;

  function automatic bit off_page(addr_t addr);
    return addr % PAGE_BYTES == PAGE_OFFSET;
  endfunction

  task automatic test_rate_ref_int8_offset();
    rate_result_t result;
    layer_t layer;
    settings_from_plusargs();
    rate_measure("rate_ref_int8_offset", TARGET, result);
    check(result.charge == REFERENCE_CHARGE && result.beats == REFERENCE_BEATS,
          $sformatf("case charges %0d and reads %0d beats a step, not the reference step", result.charge,
                    result.beats));

    // Placement of the rings, the model and every job's regions
    layer = result.layer;
    foreach (list.tenants[index]) begin
      check(off_page(list.tenants[index].dring) && off_page(list.tenants[index].cring),
            $sformatf("rings at %h and %h, not %0d bytes past a page", list.tenants[index].dring,
                      list.tenants[index].cring, PAGE_OFFSET));
    end
    check(off_page(layer.gate_wptr) && off_page(layer.gate_bptr) && off_page(layer.proj_wptr) &&
              off_page(layer.proj_bptr),
          $sformatf("weights and biases at %h, %h, %h and %h, not %0d bytes past a page", layer.gate_wptr,
                    layer.gate_bptr, layer.proj_wptr, layer.proj_bptr, PAGE_OFFSET));
    foreach (list.jobs[index]) begin
      job_t job = model.read_job(list.jobs[index].desc);
      check(off_page(job.model_ptr) && off_page(job.input_ptr) && off_page(job.output_ptr) &&
                off_page(job.state_ptr) && off_page(job.scratch_ptr),
            $sformatf("job %0d has a region that does not start %0d bytes past a page", index, PAGE_OFFSET));
    end

    $display("rate_ref_int8_offset: %.0f cycles per step with every buffer %0d bytes past a 4 KB boundary",
             result.cycles, PAGE_OFFSET);
    rate_check("rate_ref_int8_offset", result);
    finish("rate_ref_int8_offset");
  endtask
end
