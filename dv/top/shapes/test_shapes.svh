// Shapes that the two row engines share unevenly, at the pnr size
if (1) begin : shapes
  localparam string TEST_NAME = "shapes";
  `include "formats_body.svh"

  // Each case and the shape its steps must show
  string wanted[$] = '{"odd_cells", "single_cell", "proj_one_row", "proj_three_rows", "fc_one_row", "fc_three_rows",
                       "gru_three_groups", "dense_lstm", "dense_wide_odd", "mixed_formats", "proj_then_plain",
                       "plain_then_proj"};
  bit shown[string];
  string evidence[string];

  // Units the model gives a phase of a layer, and those dealt to one engine
  function automatic int model_units(layer_t layer, int phase);
    if (phase == 1) return layer.kind == PLSTM ? layer.proj : 0;
    return layer.cells;
  endfunction

  // Columns of the operand, x then h_t-1, by the layer type
  function automatic int model_columns(layer_t layer);
    case (layer.kind)
      PLSTM: return layer.width_in + layer.proj;
      FC: return layer.width_in;
      default: return layer.width_in + layer.cells;
    endcase
  endfunction

  function automatic int engine_share(int units, int engine);
    return (units + 1 - engine) / 2;
  endfunction

  // The steps of the case against the model's layers, then the case's own shape
  function automatic void check_steps(string name);
    job_t job = model.read_job(list.jobs[0].desc);
    int layers = int'(expected_image.read_le(job.model_ptr + 8, 1));
    layer_t layer[$];
    deal_step_t steps[$] = deal_log;
    bit step_seen[int];
    bit found = 0;
    bit formats[2] = '{0, 0};
    bit odd_groups[int];
    string note = "";
    for (int index = 0; index < layers; index++) layer.push_back(model.read_layer(job.model_ptr + 64 + addr_t'(128 * index)));
    steps.sort() with (item.order);
    check(steps.size() == job.frames * layers, $sformatf("%s: %0d steps closed by both engines, %0d expected", name,
                                                         steps.size(), job.frames * layers));
    foreach (steps[index]) begin
      deal_step_t step = steps[index];
      layer_t want;
      int key = step.layer * 256 + step.frame;
      if (step.layer >= layers) begin
        check(0, $sformatf("%s: step of layer %0d in a model of %0d layers", name, step.layer, layers));
        continue;
      end
      want = layer[step.layer];
      check(!step_seen.exists(key), $sformatf("%s: layer %0d frame %0d stepped twice", name, step.layer, step.frame));
      step_seen[key] = 1;
      check(step.ltype == want.kind && step.units[0] == want.cells && step.units[1] == model_units(want, 1) &&
            step.k == want.k_x + want.k_h && step.columns == model_columns(want) && step.gate_fmt == want.gate_fmt &&
            (want.kind != PLSTM || (step.k_p == want.k_p && step.proj_fmt == want.proj_fmt)),
            $sformatf("%s: layer %0d step of type %0d, %0d cells, %0d rows, K %0d, %0d columns, the model's layer %0d, %0d, %0d, %0d, %0d",
                      name, step.layer, step.ltype, step.units[0], step.units[1], step.k, step.columns, want.kind,
                      want.cells, model_units(want, 1), want.k_x + want.k_h, model_columns(want)));
      for (int engine = 0; engine < 2; engine++) begin
        for (int phase = 0; phase < 2; phase++) begin
          check(step.taken[engine][phase] == engine_share(model_units(want, phase), engine),
                $sformatf("%s: layer %0d frame %0d, engine %0d took %0d units of phase %0d, the model deals it %0d",
                          name, step.layer, step.frame, engine, step.taken[engine][phase], phase,
                          engine_share(model_units(want, phase), engine)));
        end
      end
      formats[step.gate_fmt] = 1;
      if (step.ltype == PLSTM) formats[step.proj_fmt] = 1;
    end

    // What makes the case
    foreach (steps[index]) begin
      deal_step_t step = steps[index];
      deal_step_t next = steps[index < steps.size() - 1 ? index + 1 : index];
      bit has_next = index < steps.size() - 1;
      case (name)
        "odd_cells": if (step.units[0] % 2 == 1 && step.units[0] > 1 && step.taken[0][0] == step.taken[1][0] + 1) begin
          found = 1;
          note = $sformatf("%0d cells dealt %0d and %0d", step.units[0], step.taken[0][0], step.taken[1][0]);
        end
        "single_cell": if (step.units[0] == 1 && step.taken[0][0] == 1 && step.taken[1][0] == 0) begin
          found = 1;
          note = "one cell, engine 1 idle in the gate phase";
        end
        "proj_one_row": if (step.ltype == PLSTM && step.units[1] == 1 && step.taken[1][1] == 0) begin
          found = 1;
          note = "projection of one row, engine 1 idle in the projection phase";
        end
        "proj_three_rows": if (step.ltype == PLSTM && step.units[1] == 3) begin
          found = 1;
          note = $sformatf("projection of three rows dealt %0d and %0d", step.taken[0][1], step.taken[1][1]);
        end
        "fc_one_row": if (step.ltype == FC && step.units[0] == 1 && step.taken[1][0] == 0) begin
          found = 1;
          note = "FC of one row, engine 1 idle";
        end
        "fc_three_rows": if (step.ltype == FC && step.units[0] == 3) begin
          found = 1;
          note = $sformatf("FC of three rows dealt %0d and %0d", step.taken[0][0], step.taken[1][0]);
        end
        "gru_three_groups": if (step.ltype == GRU && (step.k / LANES) % 2 == 1 && step.k % LANES == 0) begin
          odd_groups[step.k] = 1;
          found = 1;
        end
        "dense_lstm": if (step.ltype == LSTM && step.k == step.columns) begin
          found = 1;
          note = $sformatf("dense LSTM rows of %0d columns", step.k);
        end
        "dense_wide_odd": if (step.ltype == LSTM && step.k > step.columns - LANES && step.units[0] % 2 == 1) begin
          found = 1;
          note = $sformatf("LSTM rows of %0d nonzeros in %0d columns, %0d cells", step.k, step.columns, step.units[0]);
        end
        "mixed_formats": if (formats[0] && formats[1]) begin
          found = 1;
          note = "INT8 and INT4 matrices in one job";
        end
        "proj_then_plain": if (has_next && step.ltype == PLSTM && next.ltype != PLSTM) begin
          found = 1;
          note = "projected step followed by a plain one";
        end
        "plain_then_proj": if (has_next && step.ltype != PLSTM && next.ltype == PLSTM) begin
          found = 1;
          note = "plain step followed by a projected one";
        end
        default: ;
      endcase
    end
    if (odd_groups.size() != 0) begin
      note = "GRU rows of odd group counts:";
      foreach (odd_groups[k]) note = {note, $sformatf(" %0d groups (K %0d)", k / LANES, k)};
    end
    check(found, $sformatf("%s: no step of the case shows its shape", name));
    if (found) begin
      shown[name] = 1;
      evidence[name] = $sformatf("%s (%0d steps)", note, steps.size());
    end
  endfunction

  task automatic test_shapes();
    int first_error;
    watchdog_limit = 60_000_000;
    settings_from_plusargs();
    read_names("formats.list");
    deal_checks = 1;
    deal_complete = 1;
    foreach (names[index]) begin
      deal_log.delete();
      first_error = errors;
      run_one(names[index]);
      check_steps(names[index]);
      if (errors != first_error && (failed.size() == 0 || failed[$] != names[index])) failed.push_back(names[index]);
    end

    // Every shape of the list ran and showed itself
    foreach (wanted[index]) begin
      if (shown.exists(wanted[index])) begin
        $display("shape %s ran: %s", wanted[index], evidence[wanted[index]]);
      end else begin
        check(0, $sformatf("shape %s did not run or did not show", wanted[index]));
      end
    end
    $display("%0d of %0d shapes shown, %0d steps checked against the deal, %0d and %0d units taken and %0d and %0d columns handed over by the engines",
             shown.size(), wanted.size(), deal_steps_checked, deal_units[0], deal_units[1], column_count[0],
             column_count[1]);
    $display("%0d of %0d cases passed", names.size() - failed.size(), names.size());
    deal_report(TEST_NAME);
    report_clients(TEST_NAME);
    if (failed.size() != 0 || errors != 0) $fatal(1, "failed cases: %p, %0d checks failed", failed, errors);
    $display("PASS %s", TEST_NAME);
    $finish;
  endtask
end
