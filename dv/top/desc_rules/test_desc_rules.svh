// Validation rules past the first example of each field code, the check order and the layer
// reported, and fields the rules leave unchecked, pnr build
if (1) begin : desc_rules
  localparam int TENANT = 0;
  localparam int MAX_COLS = 64 * LANES;
  localparam longint LIMIT = 200_000;

  // Targets of a field write
  localparam int DESCRIPTOR = -1;
  localparam int HEADER = -2;

  // Layer descriptor byte offsets
  localparam int TYPE = 0;
  localparam int IN_WIDTH = 2;
  localparam int CELLS = 4;
  localparam int PROJ = 6;
  localparam int K_X = 8;
  localparam int K_H = 10;
  localparam int K_P = 12;
  localparam int GATE_WPTR = 16;
  localparam int GATE_BPTR = 24;
  localparam int PROJ_WPTR = 32;
  localparam int PROJ_BPTR = 40;
  localparam int PROJ_RQ = 80;
  localparam int OUT_RQ = 84;

  // Byte offset of the shift of requantization pair entry
  function automatic int shift_of(int pair_offset);
    return pair_offset + 2;
  endfunction

  function automatic int gate_rq(int entry);
    return 48 + 4 * entry;
  endfunction

  typedef struct {
    int item;
    int target;
    int offset;
    int bytes;
    longint unsigned value;
    bit merge;
  } poke_t;

  string names[$];
  int codes[$];
  int layers[$];
  poke_t pokes[$];

  // A case expects its field code and layer from the validation table; code 0 runs clean
  function automatic void add(string name, int code, int layer);
    names.push_back(name);
    codes.push_back(code);
    layers.push_back(layer);
  endfunction

  function automatic void set(int target, int offset, int bytes, longint unsigned value, bit merge = 0);
    poke_t entry;
    entry.item = names.size() - 1;
    entry.target = target;
    entry.offset = offset;
    entry.bytes = bytes;
    entry.value = value;
    entry.merge = merge;
    pokes.push_back(entry);
  endfunction

  // The stack is a projected LSTM (I 16, H 8, P 8), a GRU, an LSTM and an FC layer with sigmoid,
  // each of width 8 after the first
  function automatic void build_cases();
    longint unsigned above = 64'h1 << 40;

    add("frames 65", 'h01, 0);
    set(DESCRIPTOR, 6, 1, 65);
    add("frames 0 before active_mask 0", 'h01, 0);
    set(DESCRIPTOR, 6, 1, 0);
    set(DESCRIPTOR, 8, 8, 0);
    add("active_mask with a bit at STREAMS", 'h02, 0);
    set(DESCRIPTOR, 8, 8, (64'h1 << STREAMS) | 1);
    add("active_mask bit 63", 'h02, 0);
    set(DESCRIPTOR, 8, 8, 64'h8000_0000_0000_0001);
    add("reset_mask before model_ptr", 'h08, 0);
    set(DESCRIPTOR, 16, 8, 64'h1 << STREAMS);
    set(DESCRIPTOR, 24, 8, 8, 1);
    add("model_ptr at 2^40 above the real header", 'h03, 0);
    set(DESCRIPTOR, 24, 8, above, 1);
    add("input_ptr bit 63", 'h04, 0);
    set(DESCRIPTOR, 32, 8, 64'h8000_0000_0000_0000, 1);
    add("output_ptr at 2^40", 'h05, 0);
    set(DESCRIPTOR, 40, 8, above, 1);
    add("state_ptr before scratch_ptr", 'h06, 0);
    set(DESCRIPTOR, 48, 8, 16, 1);
    set(DESCRIPTOR, 56, 8, above, 1);
    add("magic before layers", 'h10, 0);
    set(HEADER, 3, 1, 'h4C);
    set(HEADER, 8, 1, 0);
    add("layers 9", 'h11, 0);
    set(HEADER, 8, 1, 9);

    add("type bit 3 in layer 2", 'h20, 2);
    set(2, TYPE, 1, 8, 1);
    add("in_width not a multiple of LANES", 'h21, 0);
    set(0, IN_WIDTH, 2, 18);
    add("cells 0 in layer 3", 'h22, 3);
    set(3, CELLS, 2, 0);
    add("GRU gate rows past 4096 in layer 1", 'h22, 1);
    set(1, CELLS, 2, 1368);
    add("LSTM gate rows past 4096 in layer 2", 'h22, 2);
    set(2, CELLS, 2, 1028);
    add("FC rows past 4096 in layer 3", 'h22, 3);
    set(3, CELLS, 2, 4100);
    add("projected LSTM H past MAX_COLS", 'h22, 0);
    set(0, CELLS, 2, MAX_COLS + LANES);
    add("proj past 4096", 'h23, 0);
    set(0, PROJ, 2, 4100);
    add("proj nonzero on an LSTM in layer 2", 'h23, 2);
    set(2, PROJ, 2, LANES);
    add("proj 0 before I + R", 'h23, 0);
    set(0, IN_WIDTH, 2, MAX_COLS);
    set(0, PROJ, 2, 0);
    add("I + R before k_x", 'h21, 0);
    set(0, IN_WIDTH, 2, MAX_COLS);
    set(0, K_X, 2, 2);
    add("GRU I + R past MAX_COLS in layer 1", 'h21, 1);
    set(1, IN_WIDTH, 2, MAX_COLS);
    add("k_x not a multiple of LANES in layer 2", 'h24, 2);
    set(2, K_X, 2, 2);
    add("I of 0 in layer 2 fails k_x before the chain", 'h24, 2);
    set(2, IN_WIDTH, 2, 0);
    add("k_h on an FC layer in layer 3", 'h25, 3);
    set(3, K_H, 2, LANES);
    add("k_x and k_h both 0 in layer 1", 'h25, 1);
    set(1, K_X, 2, 0);
    set(1, K_H, 2, 0);
    add("k_h not a multiple of LANES", 'h25, 0);
    set(0, K_H, 2, 2);
    add("k_p past H", 'h26, 0);
    set(0, K_P, 2, 12);
    add("k_p nonzero on a GRU in layer 1", 'h26, 1);
    set(1, K_P, 2, LANES);
    add("chain before gate_wptr in layer 3", 'h27, 3);
    set(3, IN_WIDTH, 2, 12);
    set(3, GATE_WPTR, 8, 8, 1);
    add("gate_bptr at 2^40", 'h29, 0);
    set(0, GATE_BPTR, 8, above, 1);
    add("proj_bptr misaligned", 'h2B, 0);
    set(0, PROJ_BPTR, 8, 32, 1);
    add("GRU shift of gate_rq[5] in layer 1", 'h2C, 1);
    set(1, shift_of(gate_rq(5)), 1, 48);
    add("shift of proj_rq", 'h2C, 0);
    set(0, shift_of(PROJ_RQ), 1, 48);
    add("LSTM shift of gate_rq[7] in layer 2", 'h2C, 2);
    set(2, shift_of(gate_rq(7)), 1, 63);
    add("FC sigmoid shift of out_rq in layer 3", 'h2C, 3);
    set(3, shift_of(OUT_RQ), 1, 48);
    add("shift in layer 0 before type in layer 1", 'h2C, 0);
    set(0, shift_of(OUT_RQ), 1, 48);
    set(1, TYPE, 1, 4, 1);

    add("FC of 6 rows, not a multiple of LANES, in layer 3", 0, 0);
    set(3, CELLS, 2, 6);
    add("shifts of unused pairs", 0, 0);
    set(1, shift_of(gate_rq(6)), 1, 63);
    set(1, shift_of(gate_rq(7)), 1, 48);
    set(1, shift_of(PROJ_RQ), 1, 63);
    set(2, shift_of(PROJ_RQ), 1, 48);
    add("FC with ReLU and shifts of unused pairs", 0, 0);
    set(3, TYPE, 1, 8'h43);
    set(3, shift_of(OUT_RQ), 1, 63);
    set(3, shift_of(PROJ_RQ), 1, 63);
    for (int entry = 1; entry < 8; entry++) set(3, shift_of(gate_rq(entry)), 1, 48);
    add("projection pointers of other types", 0, 0);
    set(1, PROJ_WPTR, 8, above | 8);
    set(1, PROJ_BPTR, 8, 64'h8000_0000_0000_0020);
    set(2, PROJ_WPTR, 8, 1);
    set(3, PROJ_BPTR, 8, above);
    add("last stream alone, every stream reset", 0, 0);
    set(DESCRIPTOR, 8, 8, 64'h1 << (STREAMS - 1));
    set(DESCRIPTOR, 16, 8, (64'h1 << STREAMS) - 1);
  endfunction

  // Writes a field into both images and returns its old value
  function automatic longint unsigned poke(addr_t addr, int bytes, longint unsigned value);
    longint unsigned old = mem.image.read_le(addr, bytes);
    mem.image.write_le(addr, bytes, value);
    expected_image.write_le(addr, bytes, value);
    return old;
  endfunction

  function automatic addr_t field_addr(poke_t entry, addr_t desc, addr_t model_ptr);
    if (entry.target == DESCRIPTOR) return desc + addr_t'(entry.offset);
    if (entry.target == HEADER) return model_ptr + addr_t'(entry.offset);
    return model_ptr + 64 + addr_t'(128 * entry.target + entry.offset);
  endfunction

  // Bursts of any client but the descriptor fetch and the completion records
  longint step_bursts = 0;

  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready && m_axi_arid != 0) step_bursts++;
    if (m_axi_awvalid && m_axi_awready && m_axi_awid != COMPLETION_ID) step_bursts++;
  end

  task automatic test_desc_rules();
    int size;
    int failures = 0;
    int clean = 0;
    watchdog_limit = 3_000_000;
    settings_from_plusargs();
    load_case("desc_rules");
    mem.latency_min = 1;
    mem.latency_max = 100;
    mem.backpressure_pct = 20;
    reset_block();
    check_identity();
    irq_mon.allowed = 16'h1 << TENANT;
    setup_tenant(list.tenants[list.find_tenant(TENANT)]);
    size = list.tenants[list.find_tenant(TENANT)].dring_size;
    build_cases();
    check(names.size() <= list.jobs.size(), $sformatf("%0d cases for %0d jobs", names.size(), list.jobs.size()));

    foreach (names[item]) begin
      automatic int index = job_index(TENANT, item);
      automatic addr_t desc = list.jobs[index].desc;
      automatic addr_t model_ptr = model.read_job(desc).model_ptr;
      automatic addr_t addrs[$];
      automatic longint unsigned olds[$];
      automatic int bytes[$];
      automatic cpl_t want;
      automatic cpl_t got;
      automatic longint bursts_before;

      foreach (pokes[entry]) begin
        if (pokes[entry].item != item) continue;
        begin
          automatic addr_t addr = field_addr(pokes[entry], desc, model_ptr);
          automatic longint unsigned old = mem.image.read_le(addr, pokes[entry].bytes);
          void'(poke(addr, pokes[entry].bytes, pokes[entry].merge ? old | pokes[entry].value : pokes[entry].value));
          addrs.push_front(addr);
          olds.push_front(old);
          bytes.push_front(pokes[entry].bytes);
        end
      end

      // The reference model must agree with the table before the design is asked
      expect_plain(index);
      want = want_records[job_id_of(index)];
      if (codes[item] == 0) begin
        check(want.status == ST_OK, $sformatf("%s: reference model gives status %0d field %0h", names[item],
                                              want.status, want.field));
      end else begin
        check(want.status == ST_DESC && want.field == codes[item] && want.layer == layers[item] && want.frame == 0,
              $sformatf("%s: reference model gives %0d/%0h/%0d/%0d, the table %0d/%0h/%0d/0", names[item],
                        want.status, want.field, want.layer, want.frame, ST_DESC, codes[item], layers[item]));
      end

      bursts_before = step_bursts;
      ring_doorbell(TENANT, (item + 1) % size);
      wait_record(job_id_of(index), 16'h1 << TENANT, LIMIT);
      got = got_records[job_id_of(index)];
      $display("%s: record %0d/%0h/%0d/%0d", names[item], got.status, got.field, got.layer, got.frame);
      check(got == want, $sformatf("%s: record %0d/%0h/%0d/%0d, expected %0d/%0h/%0d/%0d", names[item], got.status,
                                   got.field, got.layer, got.frame, want.status, want.field, want.layer, want.frame));
      if (codes[item] == 0) begin
        clean++;
      end else begin
        failures++;
        check(step_bursts == bursts_before, $sformatf("%s: %0d bursts beyond descriptors and the record", names[item],
                                                      step_bursts - bursts_before));
      end

      // The model and the descriptor go back for the next job, in reverse order of the writes
      foreach (addrs[entry]) void'(poke(addrs[entry], bytes[entry], olds[entry]));
    end

    check_outcome('0);
    check(clean == 5 && failures == names.size() - clean, $sformatf("%0d clean and %0d failing cases", clean, failures));
    check_counter(TENANT, "ERRORS_LO", failures);
    check_counter(TENANT, "JOBS_LO", names.size());
    check_counter(TENANT, "ARRAY_CYCLES_LO", want_charge[TENANT]);
    finish("desc_rules");
  endtask
end
