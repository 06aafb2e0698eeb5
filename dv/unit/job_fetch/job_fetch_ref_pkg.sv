// Reference model and descriptor generator for the job fetcher test
package job_fetch_ref_pkg;
  import bnp_pkg::*;

  typedef logic [511:0] beat_t;
  typedef logic [1023:0] layer_bits_t;

  // Expected outcome of one ring entry
  typedef struct {
    status_e status;
    field_e field;
    int layer;
    logic [31:0] job_id;
    logic [15:0] group;
    int frames;
    int layers;
    logic [63:0] active_mask;
    logic [63:0] reset_mask;
    int reads;
    logic [39:0] read_addr[3];
    int read_beats[3];
    layer_entry_t entry[8];
    bit directed;
  } expect_t;

  // Generator view of a layer, before packing
  typedef struct {
    int ltype;
    int type_reserved;
    int gate_fmt;
    int proj_fmt;
    int fc_act;
    int in_width;
    int cells;
    int proj;
    int k_x;
    int k_h;
    int k_p;
    logic [63:0] gate_wptr;
    logic [63:0] gate_bptr;
    logic [63:0] proj_wptr;
    logic [63:0] proj_bptr;
    logic [31:0] rq[10];
  } layer_gen_t;

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [63:0] rand_ptr();
    logic [63:0] ptr;
    ptr = rand64();
    ptr[63:40] = '0;
    ptr[5:0] = '0;
    return ptr;
  endfunction

  // A multiple of LANES from lo to hi lanes, often at the ends
  function automatic int rand_lanes(int lo, int hi);
    int pick;
    if (hi < lo) return lo * LANES;
    pick = $urandom_range(0, 7);
    if (pick == 0) return lo * LANES;
    if (pick == 1) return hi * LANES;
    return $urandom_range(hi, lo) * LANES;
  endfunction

  // Cells or projection rows from lo to hi: often one, an odd count, the upper end or a
  // multiple of LANES
  function automatic int rand_units(int lo, int hi);
    int pick;
    int value;
    if (hi <= lo) return lo;
    pick = $urandom_range(0, 9);
    if (pick == 0) return lo;
    if (pick == 1) return hi;
    if (pick <= 3) value = $urandom_range(hi, lo) | 1;
    else if (pick <= 5) value = $urandom_range(hi, lo);
    else value = LANES * $urandom_range(hi / LANES, (lo + LANES - 1) / LANES);
    if (value > hi) value = hi;
    if (value < lo) value = lo;
    return value;
  endfunction

  function automatic logic [31:0] rand_rq(bit used);
    logic [31:0] rq;
    rq = $urandom;
    rq[21:16] = used ? 6'($urandom_range(47, 0)) : 6'($urandom_range(63, 0));
    return rq;
  endfunction

  // A valid layer on input width in_width
  function automatic layer_gen_t gen_layer(int in_width, bit last);
    layer_gen_t g;
    int room;
    int rec;
    room = (MAX_COLS - in_width) / LANES;
    g.ltype = $urandom_range(3, 0);
    // An input narrower than LANES leaves no valid k_x, so the layer needs an h part
    if (in_width < LANES && g.ltype == 3) g.ltype = $urandom_range(2, 0);
    g.type_reserved = 0;
    g.gate_fmt = $urandom_range(1, 0);
    g.proj_fmt = $urandom_range(1, 0);
    g.fc_act = $urandom_range(3, 0);
    g.in_width = in_width;
    g.proj = 0;
    g.k_p = 0;
    case (g.ltype)
      0, 2: begin
        g.cells = rand_units((in_width < LANES) ? LANES : 1, room * LANES);
        rec = g.cells;
      end
      1: begin
        g.cells = rand_units(LANES, (MAX_COLS < MAX_ROWS / 4) ? MAX_COLS : MAX_ROWS / 4);
        g.proj = rand_units((in_width < LANES) ? LANES : 1, room * LANES);
        g.k_p = rand_lanes(1, g.cells / LANES);
        rec = g.proj;
      end
      default: begin
        g.cells = last ? rand_units(1, MAX_ROWS) : rand_units(1, MAX_COLS - LANES);
        rec = 0;
      end
    endcase
    g.k_x = rand_lanes(0, in_width / LANES);
    g.k_h = rand_lanes(0, rec / LANES);
    if (g.k_x == 0 && g.k_h == 0) begin
      if (in_width >= LANES) g.k_x = LANES;
      else g.k_h = LANES;
    end
    g.gate_wptr = rand_ptr();
    g.gate_bptr = rand_ptr();
    if (g.ltype == 1) begin
      g.proj_wptr = rand_ptr();
      g.proj_bptr = rand_ptr();
    end else begin
      g.proj_wptr = rand64();
      g.proj_bptr = rand64();
    end
    for (int i = 0; i < 8; i++) begin
      g.rq[i] = rand_rq(g.ltype <= 1 || (g.ltype == 2 && i < 6) || i == 0);
    end
    g.rq[8] = rand_rq(g.ltype == 1);
    g.rq[9] = rand_rq(g.ltype != 3 || g.fc_act >= 2);
    return g;
  endfunction

  function automatic int out_width_of(layer_gen_t g);
    return (g.ltype == 1) ? g.proj : g.cells;
  endfunction

  // Layer descriptor with random reserved and ignored bits
  function automatic layer_bits_t pack_layer(layer_gen_t g);
    layer_bits_t b;
    for (int i = 0; i < 1024; i += 32) b[i+:32] = $urandom;
    b[1:0] = 2'(g.ltype);
    b[3:2] = 2'(g.type_reserved);
    b[4] = g.gate_fmt[0];
    b[5] = g.proj_fmt[0];
    b[7:6] = 2'(g.fc_act);
    b[31:16] = 16'(g.in_width);
    b[47:32] = 16'(g.cells);
    b[63:48] = 16'(g.proj);
    b[79:64] = 16'(g.k_x);
    b[95:80] = 16'(g.k_h);
    b[111:96] = 16'(g.k_p);
    b[191:128] = g.gate_wptr;
    b[255:192] = g.gate_bptr;
    b[319:256] = g.proj_wptr;
    b[383:320] = g.proj_bptr;
    for (int i = 0; i < 8; i++) b[384+32*i+:32] = g.rq[i];
    b[671:640] = g.rq[8];
    b[703:672] = g.rq[9];
    return b;
  endfunction

  function automatic bit ptr_bad(logic [63:0] ptr);
    return ptr[5:0] != 0 || ptr[63:40] != 0;
  endfunction

  function automatic longint umax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Validation of one layer descriptor, in the order of the table
  function automatic field_e layer_field(layer_bits_t b, int l, int prev_out);
    int t;
    longint in_width, cells, proj, k_x, k_h, k_p, rec, rows;
    bit used;
    t = b[1:0];
    in_width = b[31:16];
    cells = b[47:32];
    proj = b[63:48];
    k_x = b[79:64];
    k_h = b[95:80];
    k_p = b[111:96];
    rec = (t == 1) ? proj : ((t == 3) ? 0 : cells);
    rows = (t <= 1) ? 4 * cells : ((t == 2) ? 3 * cells : cells);
    if (b[3:2] != 0) return FLD_TYPE;
    if (l == 0 && (in_width == 0 || in_width % LANES != 0)) return FLD_IN_WIDTH;
    if (cells == 0 || rows > MAX_ROWS || (t == 1 && cells > MAX_COLS)) return FLD_CELLS;
    if (t == 1) begin
      if (proj == 0 || proj > MAX_ROWS) return FLD_PROJ;
    end else if (proj != 0) begin
      return FLD_PROJ;
    end
    if (in_width + rec > MAX_COLS) return FLD_IN_WIDTH;
    if (k_x % LANES != 0 || k_x > in_width) return FLD_KX;
    if (k_h % LANES != 0 || k_h > rec || k_x + k_h == 0) return FLD_KH;
    if (t == 1) begin
      if (k_p == 0 || k_p % LANES != 0 || k_p > cells) return FLD_KP;
    end else if (k_p != 0) begin
      return FLD_KP;
    end
    if (l > 0 && in_width != prev_out) return FLD_CHAIN;
    if (ptr_bad(b[191:128])) return FLD_GATE_WPTR;
    if (ptr_bad(b[255:192])) return FLD_GATE_BPTR;
    if (t == 1 && ptr_bad(b[319:256])) return FLD_PROJ_WPTR;
    if (t == 1 && ptr_bad(b[383:320])) return FLD_PROJ_BPTR;
    for (int i = 0; i < 8; i++) begin
      used = (t <= 1) || (t == 2 && i < 6) || (i == 0);
      if (used && b[384+32*i+16+:6] > 47) return FLD_SHIFT;
    end
    if (t == 1 && b[640+16+:6] > 47) return FLD_SHIFT;
    if ((t != 3 || b[7:6] >= 2) && b[672+16+:6] > 47) return FLD_SHIFT;
    return FLD_NONE;
  endfunction

  function automatic status_e error_status(dma_err_e err);
    return (err == DE_WINDOW) ? ST_WINDOW : ST_BUS;
  endfunction

  // Array cycles of a step on two engines: per matrix, the units of the busier engine
  // times rows per unit times the passes over K or over the streams
  function automatic longint ref_charge(int t, longint cells, longint proj, longint k_gate,
                                        longint k_proj);
    longint chunks, per_unit, charge;
    chunks   = STREAMS / ((STREAMS < 16) ? STREAMS : 16);
    per_unit = (t <= 1) ? 4 : ((t == 2) ? 3 : 1);
    charge   = ((cells + 1) / 2) * per_unit * umax(k_gate / LANES, chunks);
    if (t == 1) charge += ((proj + 1) / 2) * umax(k_proj / LANES, chunks);
    return charge;
  endfunction

  function automatic longint wbytes(longint rows, longint k, bit int4);
    return int4 ? (5 * rows * k) / 4 : 2 * rows * k;
  endfunction

  // Outcome of a ring entry from the bytes in memory and the error of every beat read
  function automatic expect_t ref_job(logic [39:0] entry_addr, beat_t jd, beat_t hdr,
                                      layer_bits_t layer[8], dma_err_e jd_err, dma_err_e hdr_err,
                                      dma_err_e layer_err[16]);
    expect_t e;
    logic [63:0] stream_bits;
    logic [63:0] model_ptr, input_ptr, output_ptr, state_ptr, scratch_ptr;
    longint frames, layers, state_sum, out_sum, prev_base;
    int prev_out;
    field_e f;

    stream_bits = (STREAMS == 64) ? '1 : ((64'd1 << STREAMS) - 1);
    e.status = ST_OK;
    e.field = FLD_NONE;
    e.layer = 0;
    e.job_id = '0;
    e.group = '0;
    e.frames = 0;
    e.layers = 0;
    e.active_mask = '0;
    e.reset_mask = '0;
    e.directed = 1'b0;
    e.reads = 1;
    e.read_addr[0] = entry_addr;
    e.read_beats[0] = 1;
    for (int l = 0; l < 8; l++) e.entry[l] = '0;

    // Job descriptor
    if (jd_err != DE_OK) begin
      e.status = error_status(jd_err);
      return e;
    end
    e.job_id = jd[31:0];
    e.group = jd[47:32];
    frames = jd[55:48];
    e.frames = int'(frames);
    e.active_mask = jd[127:64];
    e.reset_mask = jd[191:128];
    model_ptr = jd[255:192];
    input_ptr = jd[319:256];
    output_ptr = jd[383:320];
    state_ptr = jd[447:384];
    scratch_ptr = jd[511:448];
    f = FLD_NONE;
    if (frames < 1 || frames > 64) f = FLD_FRAMES;
    else if (e.active_mask == 0 || (e.active_mask & ~stream_bits) != 0) f = FLD_ACTIVE;
    else if ((e.reset_mask & ~stream_bits) != 0) f = FLD_RESET_MASK;
    else if (ptr_bad(model_ptr)) f = FLD_MODEL_PTR;
    else if (ptr_bad(input_ptr)) f = FLD_INPUT_PTR;
    else if (ptr_bad(output_ptr)) f = FLD_OUTPUT_PTR;
    else if (ptr_bad(state_ptr)) f = FLD_STATE_PTR;
    else if (ptr_bad(scratch_ptr)) f = FLD_SCRATCH_PTR;
    if (f != FLD_NONE) begin
      e.status = ST_DESC;
      e.field  = f;
      return e;
    end

    // Model header
    e.reads = 2;
    e.read_addr[1] = model_ptr[39:0];
    e.read_beats[1] = 1;
    if (hdr_err != DE_OK) begin
      e.status = error_status(hdr_err);
      return e;
    end
    layers = hdr[71:64];
    if (hdr[31:0] != 32'h4D50_4E42) f = FLD_MAGIC;
    else if (layers < 1 || layers > 8) f = FLD_LAYERS;
    if (f != FLD_NONE) begin
      e.status = ST_DESC;
      e.field  = f;
      return e;
    end
    e.layers = int'(layers);

    // Layer descriptors
    e.reads = 3;
    e.read_addr[2] = model_ptr[39:0] + 40'd64;
    e.read_beats[2] = 2 * int'(layers);
    prev_out = 0;
    state_sum = 0;
    out_sum = 0;
    prev_base = input_ptr;
    for (int l = 0; l < int'(layers); l++) begin
      layer_bits_t b;
      layer_entry_t x;
      int t;
      longint in_width, cells, proj, k_x, k_h, k_p, rec, out, crec, rows, prows;
      b = layer[l];
      if (layer_err[2*l] != DE_OK || layer_err[2*l+1] != DE_OK) begin
        e.status = error_status((layer_err[2*l] != DE_OK) ? layer_err[2*l] : layer_err[2*l+1]);
        return e;
      end
      f = layer_field(b, l, prev_out);
      if (f != FLD_NONE) begin
        e.status = ST_DESC;
        e.field  = f;
        e.layer  = l;
        return e;
      end
      t = b[1:0];
      in_width = b[31:16];
      cells = b[47:32];
      proj = b[63:48];
      k_x = b[79:64];
      k_h = b[95:80];
      k_p = b[111:96];
      rec = (t == 1) ? proj : ((t == 3) ? 0 : cells);
      out = (t == 1) ? proj : cells;
      crec = (t == 3) ? 0 : cells;
      rows = (t <= 1) ? 4 * cells : ((t == 2) ? 3 * cells : cells);
      prows = (t == 1) ? proj : 0;

      x.ltype = layer_type_e'(t);
      x.gate_fmt = wfmt_e'(b[4]);
      x.proj_fmt = wfmt_e'(b[5]);
      x.fc_act = fc_act_e'(b[7:6]);
      x.in_width = DIM_W'(in_width);
      x.rec_width = DIM_W'(rec);
      x.out_width = DIM_W'(out);
      x.cells = DIM_W'(cells);
      x.proj = DIM_W'(proj);
      x.gate_rows = ROW_W'(rows);
      x.k_x = K_W'(k_x);
      x.k_h = K_W'(k_h);
      x.k_p = K_W'(k_p);
      x.gate_wptr = b[167:128];
      x.gate_bptr = b[231:192];
      x.proj_wptr = b[295:256];
      x.proj_bptr = b[359:320];
      x.x_base = 40'(prev_base);
      x.out_base = (l == layers - 1) ? output_ptr[39:0] : 40'(scratch_ptr + 64 * frames * out_sum);
      x.h_base = 40'(state_ptr + 64 * state_sum);
      x.c_base = 40'(state_ptr + 64 * state_sum + 64 * rec);
      for (int i = 0; i < 8; i++) x.gate_rq[i] = b[384+32*i+:32];
      x.proj_rq = b[671:640];
      x.out_rq = b[703:672];
      x.charge = CHARGE_W'(ref_charge(t, cells, proj, k_x + k_h, k_p));
      x.step_bytes =
          STEP_BYTES_W'(wbytes(rows, k_x + k_h, b[4]) + 8 * rows + wbytes(prows, k_p, b[5]) +
                        8 * prows + 64 * (in_width + 2 * rec + out) + 256 * crec);
      x.is_last = (l == layers - 1);
      e.entry[l] = x;

      prev_base = x.out_base;
      state_sum += rec + 2 * crec;
      out_sum += out;
      prev_out = int'(out);
    end
    return e;
  endfunction

endpackage
