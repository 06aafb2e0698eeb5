// Job fetcher unit test: ring and completion room model, descriptor memory behind an
// in-order read responder with random latency and errors, a scheduler side with random
// start_ready and frees, and a descriptor table reader.
module tb_job_fetch;
  import bnp_pkg::*;
  import job_fetch_ref_pkg::*;

  localparam int WATCHDOG = 4_000_000;
  localparam int SOLID = 4;
  localparam logic [63:0] STREAM_BITS = (STREAMS == 64) ? '1 : ((64'd1 << STREAMS) - 1);

  // Ways to break or disturb a job
  typedef enum int {
    MU_NONE,
    MU_FRAMES,
    MU_ACTIVE,
    MU_RESET_MASK,
    MU_MODEL_PTR,
    MU_INPUT_PTR,
    MU_OUTPUT_PTR,
    MU_STATE_PTR,
    MU_SCRATCH_PTR,
    MU_MAGIC,
    MU_LAYERS,
    MU_TYPE,
    MU_IN_WIDTH,
    MU_CELLS,
    MU_PROJ,
    MU_IN_REC,
    MU_KX,
    MU_KH,
    MU_KP,
    MU_CHAIN,
    MU_GATE_WPTR,
    MU_GATE_BPTR,
    MU_PROJ_WPTR,
    MU_PROJ_BPTR,
    MU_SHIFT,
    MU_ERR_JOB,
    MU_ERR_MODEL,
    MU_ERR_LAYER,
    MU_COUNT
  } mutation_e;

  typedef enum int {
    PH_RANDOM,
    PH_DRAIN,
    PH_THROUGHPUT,
    PH_THROUGHPUT_DRAIN,
    PH_DONE
  } phase_e;

  typedef struct {
    logic [39:0] addr;
    int beats;
    int start;
    int tenant;
  } read_t;

  typedef struct {
    int due;
    int tenant;
    int slot;
  } free_t;

  typedef struct {
    int jslot;
    int layer;
  } table_read_t;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;

  bnp_ring_if ring ();
  bnp_cfg_if cfg ();
  bnp_ctrl_if ctrl ();
  bnp_dma_rd_if desc_rd ();
  bnp_job_if job ();
  bnp_desc_if desc ();

  bnp_job_fetch dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ring   (ring.fetch),
      .cfg    (cfg.user),
      .ctrl   (ctrl.fetch),
      .desc_rd(desc_rd.client),
      .job    (job.fetch),
      .desc   (desc.owner)
  );

  // Settings
  int unsigned seed;
  int random_jobs;
  int errors = 0;
  int cycle = 0;
  phase_e phase = PH_RANDOM;

  // Memory and error map by beat address
  beat_t mem[longint];
  dma_err_e err_map[longint];
  logic [39:0] region_next = 40'h12_0000_0000;

  // Ring and completion room per tenant
  int ring_size[TENANTS];
  logic [39:0] ring_base[TENANTS];
  int ring_head[TENANTS];
  int ring_tail[TENANTS];
  int reserved[TENANTS];
  int cpl_cap[TENANTS];
  bit enable_bit[TENANTS];
  bit hold_bit[TENANTS];
  expect_t posted[TENANTS][$];
  int posted_total = 0;
  int posted_after_reset = 0;

  // Fetch in progress per tenant
  bit active[TENANTS];
  expect_t cur[TENANTS];
  int cur_reads[TENANTS];
  int cur_slot[TENANTS];
  int cur_take[TENANTS];
  int cur_data_done[TENANTS];
  bit cur_advanced[TENANTS];
  int beats_out[TENANTS];
  bit jd_back[TENANTS];

  // Job slots as the scheduler sees them
  bit busy[TENANTS][SLOTS];
  bit busy_ok[TENANTS][SLOTS];
  logic [15:0] busy_group[TENANTS][SLOTS];
  int busy_layers[TENANTS][SLOTS];
  layer_entry_t busy_entry[TENANTS][SLOTS][8];
  int freed_cycle[TENANTS][SLOTS];
  logic [15:0] freed_group[TENANTS][SLOTS];
  bit freed_ok[TENANTS][SLOTS];
  free_t frees[$];

  // Read responder
  read_t reads[$];
  int beat_index = 0;
  int last_ready = 0;
  int lat_min = 10;
  int lat_max = 400;
  int beat_pct = 80;
  int req_ready_pct = 70;
  int start_ready_pct = 60;
  int free_delay_max = 3000;

  // Table reader
  table_read_t table_reads[$];
  bit rd_pending = 1'b0;
  table_read_t rd_cur;
  bit data_expected = 1'b0;
  bit data_compare = 1'b0;
  layer_entry_t data_entry;

  // Previous-cycle inputs and round-robin bookkeeping
  logic [TENANTS-1:0] pending_q, room_q, enable_q, hold_q;
  int solid_count[TENANTS];
  bit passed[TENANTS][TENANTS];

  // Coverage and measurements
  int field_seen[256];
  int err_seen[3][2];
  int started = 0;
  int directed_posted = 0;
  int directed_checked = 0;
  int started_ok = 0;
  int started_after_reset = 0;
  int entries_checked = 0;

  // Checked table entries of the shapes that split unevenly over the two engines
  int one_cell_seen = 0;
  int odd_cells_seen = 0;
  int one_row_fc_seen = 0;
  int one_proj_seen = 0;
  int odd_proj_seen = 0;
  int holds_seen = 0;
  int rr_checks = 0;
  int max_fetches = 0;
  int max_reads = 0;
  int resets_done = 0;
  int reset_at;
  int reset_count = 0;
  int thr_first_take = -1;
  int thr_last_start = 0;
  int thr_jobs = 0;
  longint thr_latency_sum = 0;
  int thr_latency_max = 0;

  function automatic beat_t mem_read(longint key);
    beat_t b;
    if (mem.exists(key)) return mem[key];
    for (int i = 0; i < 16; i++) b[32*i+:32] = 32'(key * 2654435761 + i * 40503);
    return b;
  endfunction

  function automatic dma_err_e err_read(longint key);
    if (err_map.exists(key)) return err_map[key];
    return DE_OK;
  endfunction

  function automatic int count_busy(int t);
    return int'(busy[t][0]) + int'(busy[t][1]);
  endfunction

  // Build one job for tenant t at its ring tail; returns 0 if the mutation does not fit
  function automatic bit build_job(int t, mutation_e mu, mutation_e mu2, bit extra_error,
                                   output expect_t e, output logic [39:0] entry_addr,
                                   output beat_t jd, output beat_t hdr, output layer_bits_t lay[8],
                                   output logic [39:0] model_base);
    layer_gen_t g[8];
    int layers;
    int in_width;
    int l;
    int prev_out;
    int rec;
    logic [63:0] model_ptr;
    dma_err_e jd_err, hdr_err;
    dma_err_e lay_err[16];
    dma_err_e kind;
    logic [63:0] ptr_flip;

    layers = $urandom_range(8, 1);
    if (mu == MU_CHAIN && layers < 2) layers = 2;
    in_width = rand_lanes(1, MAX_COLS / LANES / 2);
    for (int i = 0; i < layers; i++) begin
      g[i] = gen_layer(in_width, i == layers - 1);
      in_width = out_width_of(g[i]);
    end
    for (int i = layers; i < 8; i++) g[i] = gen_layer(LANES, 1'b0);
    model_base = region_next;
    region_next += 40'h800;
    model_ptr  = {24'h0, model_base};
    entry_addr = ring_base[t] + 40'(64 * ring_tail[t]);

    // Job descriptor and model header
    for (int i = 0; i < 16; i++) jd[32*i+:32] = $urandom;
    jd[47:32]  = 16'($urandom_range(2, 0));
    jd[55:48]  = 8'($urandom_range(64, 1));
    jd[127:64] = rand64() & STREAM_BITS;
    if (jd[127:64] == 0) jd[64] = 1'b1;
    jd[191:128] = rand64() & STREAM_BITS;
    jd[255:192] = model_ptr;
    jd[319:256] = rand_ptr();
    jd[383:320] = rand_ptr();
    jd[447:384] = rand_ptr();
    jd[511:448] = rand_ptr();
    for (int i = 0; i < 16; i++) hdr[32*i+:32] = $urandom;
    hdr[31:0] = 32'h4D50_4E42;
    hdr[71:64] = 8'(layers);

    l = $urandom_range(layers - 1, 0);
    prev_out = (l > 0) ? out_width_of(g[l-1]) : 0;
    rec = (g[l].ltype == 1) ? g[l].proj : ((g[l].ltype == 3) ? 0 : g[l].cells);
    ptr_flip = ($urandom_range(1, 0) != 0) ?
        (64'd1 << $urandom_range(5, 0)) : (64'd1 << $urandom_range(63, 40));
    jd_err = DE_OK;
    hdr_err = DE_OK;
    for (int i = 0; i < 16; i++) lay_err[i] = DE_OK;
    kind = ($urandom_range(1, 0) != 0) ? DE_WINDOW : DE_BUS;

    for (int k = 0; k < 2; k++) begin
      case ((k == 0) ? mu : mu2)
        MU_FRAMES: jd[55:48] = ($urandom_range(1, 0) != 0) ? 8'd0 : 8'($urandom_range(255, 65));
        MU_ACTIVE: begin
          if (STREAMS < 64 && $urandom_range(1, 0) != 0) begin
            jd[64+$urandom_range(63, STREAMS)] = 1'b1;
          end else begin
            jd[127:64] = '0;
          end
        end
        MU_RESET_MASK: begin
          if (STREAMS == 64) return 1'b0;
          jd[128+$urandom_range(63, STREAMS)] = 1'b1;
        end
        MU_MODEL_PTR: jd[255:192] = jd[255:192] | ptr_flip;
        MU_INPUT_PTR: jd[319:256] = jd[319:256] | ptr_flip;
        MU_OUTPUT_PTR: jd[383:320] = jd[383:320] | ptr_flip;
        MU_STATE_PTR: jd[447:384] = jd[447:384] | ptr_flip;
        MU_SCRATCH_PTR: jd[511:448] = jd[511:448] | ptr_flip;
        MU_MAGIC: hdr[31:0] = hdr[31:0] ^ (32'd1 << $urandom_range(31, 0));
        MU_LAYERS: hdr[71:64] = ($urandom_range(1, 0) != 0) ? 8'd0 : 8'($urandom_range(255, 9));
        MU_TYPE: g[l].type_reserved = $urandom_range(3, 1);
        MU_IN_WIDTH: begin
          g[0].in_width = ($urandom_range(1, 0) != 0) ? 0 :
              g[0].in_width + $urandom_range(LANES - 1, 1);
        end
        MU_CELLS: begin
          case ($urandom_range(
              2, 0
          ))
            0: g[l].cells = 0;
            1: begin
              // Gate rows just past 4,096, or H past MAX_COLS for a projected LSTM
              case (g[l].ltype)
                0: g[l].cells = MAX_ROWS / 4 + $urandom_range(LANES, 1);
                1:
                g[l].cells = ((MAX_COLS < MAX_ROWS / 4) ? MAX_COLS : MAX_ROWS / 4) +
                    $urandom_range(LANES, 1);
                2: g[l].cells = MAX_ROWS / 3 + $urandom_range(LANES, 1);
                default: g[l].cells = MAX_ROWS + $urandom_range(LANES, 1);
              endcase
            end
            default: g[l].cells = MAX_ROWS + LANES;
          endcase
        end
        MU_PROJ: begin
          if (g[l].ltype != 1) g[l].proj = $urandom_range(4 * LANES, 1);
          else if ($urandom_range(1, 0) != 0) g[l].proj = 0;
          else g[l].proj = MAX_ROWS + $urandom_range(LANES, 1);
        end
        MU_IN_REC: begin
          if (rec == 0) return 1'b0;
          g[l].in_width = MAX_COLS - rec + LANES;
        end
        MU_KX: begin
          g[l].k_x = ($urandom_range(1, 0) != 0) ? g[l].in_width + LANES :
              g[l].k_x + $urandom_range(LANES - 1, 1);
        end
        MU_KH: begin
          case ($urandom_range(
              2, 0
          ))
            0: g[l].k_h = rec + LANES;
            1: g[l].k_h = g[l].k_h + $urandom_range(LANES - 1, 1);
            default: begin
              g[l].k_h = 0;
              g[l].k_x = 0;
            end
          endcase
        end
        MU_KP: begin
          if (g[l].ltype == 1) begin
            g[l].k_p = ($urandom_range(1, 0) != 0) ? 0 : g[l].cells + LANES;
          end else begin
            g[l].k_p = LANES;
          end
        end
        MU_CHAIN: begin
          if (l == 0) l = 1;
          prev_out = out_width_of(g[l-1]);
          rec = (g[l].ltype == 1) ? g[l].proj : ((g[l].ltype == 3) ? 0 : g[l].cells);
          if (prev_out + LANES + rec <= MAX_COLS) begin
            g[l].in_width = prev_out + LANES;
          end else if (prev_out > LANES) begin
            g[l].in_width = prev_out - LANES;
            if (g[l].k_x > g[l].in_width) g[l].k_x = g[l].in_width;
          end else begin
            return 1'b0;
          end
        end
        MU_GATE_WPTR: g[l].gate_wptr = g[l].gate_wptr | ptr_flip;
        MU_GATE_BPTR: g[l].gate_bptr = g[l].gate_bptr | ptr_flip;
        MU_PROJ_WPTR: begin
          if (g[l].ltype != 1) return 1'b0;
          g[l].proj_wptr = g[l].proj_wptr | ptr_flip;
        end
        MU_PROJ_BPTR: begin
          if (g[l].ltype != 1) return 1'b0;
          g[l].proj_bptr = g[l].proj_bptr | ptr_flip;
        end
        MU_SHIFT: begin
          case ($urandom_range(
              2, 0
          ))
            0: g[l].rq[0][21:16] = 6'($urandom_range(63, 48));
            1: begin
              if (g[l].ltype == 3 && g[l].fc_act < 2) return 1'b0;
              g[l].rq[9][21:16] = 6'($urandom_range(63, 48));
            end
            default: begin
              if (g[l].ltype != 1) return 1'b0;
              g[l].rq[8][21:16] = 6'($urandom_range(63, 48));
            end
          endcase
        end
        MU_ERR_JOB: jd_err = kind;
        MU_ERR_MODEL: hdr_err = kind;
        MU_ERR_LAYER: lay_err[$urandom_range(2*layers-1, 0)] = kind;
        default: ;
      endcase
    end
    if (extra_error) begin
      case ($urandom_range(
          2, 0
      ))
        0: jd_err = kind;
        1: hdr_err = kind;
        default: lay_err[$urandom_range(2*layers-1, 0)] = kind;
      endcase
    end

    for (int i = 0; i < 8; i++) lay[i] = pack_layer(g[i]);
    e = ref_job(entry_addr, jd, hdr, lay, jd_err, hdr_err, lay_err);

    // Errors are placed on the beats that the job will read
    err_map[longint'(entry_addr>>6)] = jd_err;
    err_map[longint'(model_base>>6)] = hdr_err;
    for (int i = 0; i < 16; i++) err_map[longint'(model_base>>6)+1+i] = lay_err[i];
    return 1'b1;
  endfunction

  function automatic field_e intended_field(mutation_e mu);
    case (mu)
      MU_FRAMES: return FLD_FRAMES;
      MU_ACTIVE: return FLD_ACTIVE;
      MU_RESET_MASK: return FLD_RESET_MASK;
      MU_MODEL_PTR: return FLD_MODEL_PTR;
      MU_INPUT_PTR: return FLD_INPUT_PTR;
      MU_OUTPUT_PTR: return FLD_OUTPUT_PTR;
      MU_STATE_PTR: return FLD_STATE_PTR;
      MU_SCRATCH_PTR: return FLD_SCRATCH_PTR;
      MU_MAGIC: return FLD_MAGIC;
      MU_LAYERS: return FLD_LAYERS;
      MU_TYPE: return FLD_TYPE;
      MU_IN_WIDTH: return FLD_IN_WIDTH;
      MU_CELLS: return FLD_CELLS;
      MU_PROJ: return FLD_PROJ;
      MU_IN_REC: return FLD_IN_WIDTH;
      MU_KX: return FLD_KX;
      MU_KH: return FLD_KH;
      MU_KP: return FLD_KP;
      MU_CHAIN: return FLD_CHAIN;
      MU_GATE_WPTR: return FLD_GATE_WPTR;
      MU_GATE_BPTR: return FLD_GATE_BPTR;
      MU_PROJ_WPTR: return FLD_PROJ_WPTR;
      MU_PROJ_BPTR: return FLD_PROJ_BPTR;
      MU_SHIFT: return FLD_SHIFT;
      default: return FLD_NONE;
    endcase
  endfunction

  // Post a job; a single directed mutation is retried until the reference reports its code
  task automatic post_job(int t, mutation_e mu, mutation_e mu2, bit extra_error,
                          bit directed = 1'b0);
    expect_t e;
    logic [39:0] entry_addr, model_base;
    beat_t jd, hdr;
    layer_bits_t lay[8];
    bit fits;
    int tries;
    tries = 0;
    if (mu == MU_RESET_MASK && STREAMS == 64) mu = MU_NONE;
    if (mu2 == MU_RESET_MASK && STREAMS == 64) mu2 = MU_NONE;
    forever begin
      fits = build_job(t, mu, mu2, extra_error, e, entry_addr, jd, hdr, lay, model_base);
      tries++;
      if (fits && (mu == MU_NONE || mu >= MU_ERR_JOB || extra_error || mu2 != MU_NONE ||
                   (e.status == ST_DESC && e.field == intended_field(
              mu
          )))) begin
        break;
      end
      if (tries > 200) begin
        $error("tb: mutation %0d never produced its field", mu);
        errors++;
        break;
      end
    end
    if (directed) begin
      e.directed = 1'b1;
      directed_posted++;
    end
    store_job(t, e, entry_addr, model_base, jd, hdr, lay);
  endtask

  // Two neighbouring rules broken at once: the earlier one in table order is reported
  task automatic post_pair(int t, mutation_e first);
    expect_t e;
    logic [39:0] entry_addr, model_base;
    beat_t jd, hdr;
    layer_bits_t lay[8];
    mutation_e second;
    int tries;
    second = mutation_e'(first + 1);
    if (STREAMS == 64 && first == MU_RESET_MASK) return;
    if (STREAMS == 64 && second == MU_RESET_MASK) second = mutation_e'(second + 1);
    tries = 0;
    forever begin
      tries++;
      if (build_job(
              t, first, second, 1'b0, e, entry_addr, jd, hdr, lay, model_base
          ) && e.status == ST_DESC && e.field == intended_field(
              first
          )) begin
        break;
      end
      if (tries > 2000) begin
        fail($sformatf("tb: pair %0d and %0d never reported the first", first, second));
        return;
      end
    end
    e.directed = 1'b1;
    store_job(t, e, entry_addr, model_base, jd, hdr, lay);
    directed_posted++;
  endtask

  task automatic store_job(int t, expect_t e, logic [39:0] entry_addr, logic [39:0] model_base,
                           beat_t jd, beat_t hdr, layer_bits_t lay[8]);
    mem[longint'(entry_addr>>6)] = jd;
    mem[longint'(model_base>>6)] = hdr;
    for (int i = 0; i < 8; i++) begin
      mem[longint'(model_base>>6)+1+2*i] = lay[i][511:0];
      mem[longint'(model_base>>6)+2+2*i] = lay[i][1023:512];
    end
    posted[t].push_back(e);
    ring_tail[t] = (ring_tail[t] + 1) % ring_size[t];
    posted_total++;
    if (resets_done > 0) posted_after_reset++;
  endtask

  function automatic bit ring_has_room(int t);
    int used;
    used = (ring_tail[t] - ring_head[t] + ring_size[t]) % ring_size[t];
    return used < ring_size[t] - 1;
  endfunction

  task automatic setup_tenants(bit throughput);
    for (int t = 0; t < TENANTS; t++) begin
      ring_size[t] = throughput ? 12 : $urandom_range(8, 2);
      ring_base[t] = 40'h10_0000_0000 + 40'(t) * 40'h1_0000 + 40'(64 * $urandom_range(100, 0));
      ring_head[t] = 0;
      ring_tail[t] = 0;
      reserved[t] = 0;
      cpl_cap[t] = throughput ? 100 : $urandom_range(3, 1);
      enable_bit[t] = throughput ? (t < 8) : 1'b1;
      hold_bit[t] = 1'b0;
    end
  endtask

  task automatic clear_model();
    for (int t = 0; t < TENANTS; t++) begin
      posted[t].delete();
      active[t] = 1'b0;
      beats_out[t] = 0;
      for (int s = 0; s < SLOTS; s++) begin
        busy[t][s] = 1'b0;
        freed_cycle[t][s] = 0;
        freed_ok[t][s] = 1'b0;
      end
      solid_count[t] = 0;
      for (int u = 0; u < TENANTS; u++) passed[t][u] = 1'b0;
    end
    frees.delete();
    reads.delete();
    table_reads.delete();
    beat_index = 0;
    last_ready = 0;
    rd_pending = 1'b0;
    data_expected = 1'b0;
  endtask

  task automatic fail(string msg);
    $error("%0d (phase %0d): %s", cycle, phase, msg);
    errors++;
    if (errors > 20) $fatal(1, "job_fetch: too many errors");
  endtask

  // Check a job handed to the scheduler against its ring entry
  task automatic check_start(int t, int s, job_info_t info, status_e status, field_e field,
                             int layer);
    expect_t e;
    int other;
    if (!active[t]) begin
      fail($sformatf("start for tenant %0d without a fetch", t));
      return;
    end
    e = cur[t];
    other = 1 - s;
    if (!cur_advanced[t]) fail($sformatf("tenant %0d started before its head moved", t));
    if (cur_reads[t] != e.reads || beats_out[t] != 0) begin
      fail($sformatf(
           "tenant %0d started after %0d of %0d reads, %0d beats out",
           t,
           cur_reads[t],
           e.reads,
           beats_out[t]
           ));
    end
    if (cur_slot[t] >= 0 && cur_slot[t] != s) begin
      fail($sformatf("tenant %0d read with slot %0d, started in %0d", t, cur_slot[t], s));
    end
    if (busy[t][s]) fail($sformatf("tenant %0d slot %0d started while busy", t, s));
    if (status !== e.status || field !== e.field || layer != e.layer ||
        info.job_id !== e.job_id) begin
      fail($sformatf(
           "tenant %0d: got status %0d field %02x layer %0d id %08x, expected %0d %02x %0d %08x",
           t,
           status,
           field,
           layer,
           info.job_id,
           e.status,
           e.field,
           e.layer,
           e.job_id
           ));
    end
    if (e.status == ST_OK) begin
      if (info.stream_group !== e.group || info.frames != FRAME_CNT_W'(e.frames) ||
          info.layers != LAYER_CNT_W'(e.layers) ||
          info.active_mask !== e.active_mask[STREAMS-1:0] ||
          info.reset_mask !== e.reset_mask[STREAMS-1:0]) begin
        fail($sformatf("tenant %0d: job info differs", t));
      end
      if (busy[t][other] && busy_ok[t][other] && busy_group[t][other] == e.group) begin
        fail($sformatf("tenant %0d: group %0d started while slot %0d runs it", t, e.group, other));
      end
      if (freed_ok[t][other] && freed_group[t][other] == e.group &&
          freed_cycle[t][other] > cur_data_done[t]) begin
        holds_seen++;
      end
      started_ok++;
    end
    if (e.status == ST_DESC) field_seen[e.field]++;
    if (e.directed) directed_checked++;
    if (e.status == ST_WINDOW || e.status == ST_BUS) begin
      err_seen[(e.reads>2)?2 : e.reads-1][(e.status==ST_WINDOW)?0 : 1]++;
    end

    busy[t][s] = 1'b1;
    busy_ok[t][s] = e.status == ST_OK;
    busy_group[t][s] = e.group;
    busy_layers[t][s] = e.layers;
    for (int l = 0; l < 8; l++) busy_entry[t][s][l] = e.entry[l];
    if (e.status == ST_OK) begin
      for (int l = 0; l < e.layers; l++) table_reads.push_back('{jslot: 2 * t + s, layer: l});
    end
    frees.push_back('{due: cycle + $urandom_range(free_delay_max, 1), tenant: t, slot: s});
    active[t] = 1'b0;
    started++;
    if (resets_done > 0) started_after_reset++;
    if (phase == PH_THROUGHPUT || phase == PH_THROUGHPUT_DRAIN) begin
      thr_jobs++;
      thr_last_start = cycle;
      thr_latency_sum += cycle - cur_take[t];
      if (cycle - cur_take[t] > thr_latency_max) thr_latency_max = cycle - cur_take[t];
    end
  endtask

  function automatic bit all_quiet();
    for (int t = 0; t < TENANTS; t++) begin
      if (active[t] || posted[t].size() != 0 || busy[t][0] || busy[t][1]) return 1'b0;
    end
    return frees.size() == 0 && reads.size() == 0 && table_reads.size() == 0 && !rd_pending;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", random_jobs)) random_jobs = 1500;
    void'($urandom(seed));
    reset_at = (random_jobs < 400) ? random_jobs / 4 : 100;
    rst_n = 1'b0;
    clear_model();
    setup_tenants(1'b0);
    for (int i = 0; i < 256; i++) field_seen[i] = 0;
    for (int i = 0; i < 3; i++) begin
      err_seen[i][0] = 0;
      err_seen[i][1] = 0;
    end
    ring.base = '0;
    ring.head = '0;
    ring.pending = '0;
    ring.cpl_room = '0;
    cfg.enable = '0;
    ctrl.hold = '0;
    ctrl.clear = '0;
    desc_rd.req_ready = 1'b0;
    desc_rd.beat_valid = 1'b0;
    desc_rd.beat_data = '0;
    desc_rd.beat_last = 1'b0;
    desc_rd.beat_err = DE_OK;
    job.start_ready = 1'b0;
    job.free_valid = 1'b0;
    job.free_tenant = '0;
    job.free_slot = '0;
    desc.rd_valid = 1'b0;
    desc.rd_slot = '0;
    desc.rd_layer = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "job_fetch: watchdog at cycle %0d, phase %0d, %0d started", cycle, phase, started);
  end

  // Directed cases follow the reset: one per rule and one per pair of neighbouring rules
  int directed_next = 1;
  int directed_pair = MU_FRAMES;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      step();
    end else begin
      drive_ring();
    end
  end

  task automatic drive_ring();
    for (int u = 0; u < TENANTS; u++) begin
      ring.base[u] <= ring_base[u];
      ring.head[u] <= RING_IDX_W'(ring_head[u]);
      ring.pending[u] <= ring_head[u] != ring_tail[u];
      ring.cpl_room[u] <= reserved[u] < cpl_cap[u];
      cfg.enable[u] <= enable_bit[u];
      ctrl.hold[u] <= hold_bit[u];
    end
  endtask

  task automatic step();
    int t;
    bit elig[TENANTS];
    int fetches;

    // Takes, then the idle flags, then hand-overs
    if (ring.take_valid) begin
      t = ring.take_tenant;
      if (!(pending_q[t] && room_q[t] && enable_q[t] && !hold_q[t])) begin
        fail($sformatf("take of tenant %0d that was not eligible", t));
      end
      if (active[t]) fail($sformatf("second take of tenant %0d", t));
      if (count_busy(t) >= SLOTS) fail($sformatf("take of tenant %0d without a free slot", t));
      if (posted[t].size() == 0) begin
        fail($sformatf("take of tenant %0d with nothing posted", t));
      end else begin
        cur[t] = posted[t].pop_front();
        active[t] = 1'b1;
        cur_reads[t] = 0;
        cur_slot[t] = -1;
        cur_take[t] = cycle;
        cur_advanced[t] = 1'b0;
        jd_back[t] = 1'b0;
        reserved[t]++;
        if (thr_first_take < 0 && phase == PH_THROUGHPUT) thr_first_take = cycle;
      end
      // Round robin: no tenant that stayed eligible is passed twice by the same one
      for (int u = 0; u < TENANTS; u++) begin
        if (u != t && solid_count[u] >= SOLID) begin
          rr_checks++;
          if (passed[u][t]) fail($sformatf("tenant %0d passed twice by %0d", u, t));
          passed[u][t] = 1'b1;
        end
      end
      for (int u = 0; u < TENANTS; u++) passed[t][u] = 1'b0;
    end

    for (int u = 0; u < TENANTS; u++) begin
      if (ctrl.fetch_idle[u] !== !active[u]) begin
        fail($sformatf("fetch_idle[%0d] is %0b with fetch %0b", u, ctrl.fetch_idle[u], active[u]));
      end
    end

    if (job.start_valid && job.start_ready) begin
      check_start(int'(job.start_tenant), int'(job.start_slot), job.start_info, job.start_status,
                  job.start_field, int'(job.start_layer));
    end

    // Head moves
    if (ring.advance_valid) begin
      t = ring.advance_tenant;
      if (!active[t] || cur_advanced[t] || !jd_back[t]) begin
        fail($sformatf("advance of tenant %0d out of turn", t));
      end else begin
        cur_advanced[t] = 1'b1;
        ring_head[t] = (ring_head[t] + 1) % ring_size[t];
      end
    end

    // Read requests
    if (desc_rd.req_valid && desc_rd.req_ready) begin
      read_t r;
      t = desc_rd.req.tenant;
      if (!active[t] || cur_reads[t] >= cur[t].reads) begin
        fail($sformatf("unexpected read of tenant %0d at %010x", t, desc_rd.req.addr));
      end else begin
        int i;
        i = cur_reads[t];
        if (desc_rd.req.addr !== cur[t].read_addr[i] ||
            int'(desc_rd.req.beats_m1) + 1 != cur[t].read_beats[i] || !desc_rd.req.slot_valid) begin
          fail($sformatf(
               "tenant %0d read %0d: %010x x%0d, expected %010x x%0d",
               t,
               i,
               desc_rd.req.addr,
               desc_rd.req.beats_m1 + 1,
               cur[t].read_addr[i],
               cur[t].read_beats[i]
               ));
        end
        if (cur_slot[t] >= 0 && cur_slot[t] != int'(desc_rd.req.slot)) begin
          fail($sformatf("tenant %0d read with another slot", t));
        end
        if (i > 0 && beats_out[t] != 0)
          fail($sformatf("tenant %0d read before the last returned", t));
        cur_slot[t] = desc_rd.req.slot;
        cur_reads[t]++;
      end
      r.addr   = desc_rd.req.addr;
      r.beats  = desc_rd.req.beats_m1 + 1;
      r.tenant = t;
      r.start  = cycle + $urandom_range(lat_max, lat_min);
      if (r.start < last_ready) r.start = last_ready;
      last_ready = r.start;
      reads.push_back(r);
      beats_out[t] += r.beats;
    end

    // Frees and completion room
    job.free_valid <= 1'b0;
    if (frees.size() != 0) begin
      int pick;
      pick = -1;
      foreach (frees[i]) begin
        if (pick < 0 && frees[i].due <= cycle) pick = i;
      end
      if (pick >= 0) begin
        free_t f;
        f = frees[pick];
        frees.delete(pick);
        job.free_valid  <= 1'b1;
        job.free_tenant <= TENANT_W'(f.tenant);
        job.free_slot   <= SLOT_W'(f.slot);
        busy[f.tenant][f.slot] = 1'b0;
        freed_cycle[f.tenant][f.slot] = cycle;
        freed_group[f.tenant][f.slot] = busy_group[f.tenant][f.slot];
        freed_ok[f.tenant][f.slot] = busy_ok[f.tenant][f.slot];
        reserved[f.tenant]--;
      end
    end

    // Table reader
    if (data_expected) begin
      if (!desc.rd_data_valid) begin
        fail("table read data missing");
      end else
      if (!data_compare) begin
      end else if (desc.rd_data !== data_entry) begin
        fail($sformatf(
             "table slot %0d layer %0d:\n  got %h\n  exp %h",
             rd_cur.jslot,
             rd_cur.layer,
             desc.rd_data,
             data_entry
             ));
      end else begin
        entries_checked++;
        if (data_entry.ltype != LT_FC && data_entry.cells == 1) one_cell_seen++;
        if (data_entry.ltype == LT_FC && data_entry.cells == 1) one_row_fc_seen++;
        if (data_entry.cells > 1 && data_entry.cells[0]) odd_cells_seen++;
        if (data_entry.ltype == LT_PLSTM && data_entry.proj == 1) one_proj_seen++;
        if (data_entry.ltype == LT_PLSTM && data_entry.proj > 1 && data_entry.proj[0])
          odd_proj_seen++;
      end
    end else if (desc.rd_data_valid) begin
      fail("table read data without a read");
    end
    data_expected = 1'b0;
    if (rd_pending && desc.rd_ready) begin
      rd_pending = 1'b0;
      data_expected = 1'b1;
      data_compare = busy[rd_cur.jslot/2][rd_cur.jslot%2] && busy_ok[rd_cur.jslot/2][rd_cur.jslot%2];
      data_entry = busy_entry[rd_cur.jslot/2][rd_cur.jslot%2][rd_cur.layer];
    end
    if (!rd_pending) begin
      if (table_reads.size() != 0) begin
        rd_cur = table_reads.pop_front();
        rd_pending = busy[rd_cur.jslot/2][rd_cur.jslot%2];
      end else if ($urandom_range(2, 0) == 0) begin
        rd_cur.jslot = $urandom_range(JOB_SLOTS - 1, 0);
        rd_pending = busy[rd_cur.jslot/2][rd_cur.jslot%2] && busy_ok[rd_cur.jslot/2][rd_cur.jslot%2];
        if (rd_pending)
          rd_cur.layer = $urandom_range(busy_layers[rd_cur.jslot/2][rd_cur.jslot%2] - 1, 0);
      end
    end
    desc.rd_valid <= rd_pending;
    desc.rd_slot <= JSLOT_W'(rd_cur.jslot);
    desc.rd_layer <= LAYER_W'(rd_cur.layer);

    // Read responder: in order, random latency and gaps
    desc_rd.beat_valid <= 1'b0;
    if (reads.size() != 0 && reads[0].start <= cycle && $urandom_range(99, 0) < beat_pct) begin
      read_t  r;
      longint key;
      r   = reads[0];
      key = longint'(r.addr >> 6) + beat_index;
      desc_rd.beat_valid <= 1'b1;
      desc_rd.beat_err   <= err_read(key);
      desc_rd.beat_data  <= (err_read(key) != DE_OK) ? {16{$urandom}} : mem_read(key);
      desc_rd.beat_last  <= beat_index == r.beats - 1;
      if (active[r.tenant]) begin
        beats_out[r.tenant]--;
        if (cur_reads[r.tenant] == 1) jd_back[r.tenant] = 1'b1;
        if (beats_out[r.tenant] == 0) cur_data_done[r.tenant] = cycle;
      end
      if (beat_index == r.beats - 1) begin
        void'(reads.pop_front());
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
    fetches = 0;
    for (int u = 0; u < TENANTS; u++) fetches += int'(active[u]);
    if (fetches > max_fetches) max_fetches = fetches;
    if (reads.size() > max_reads) max_reads = reads.size();

    desc_rd.req_ready <= $urandom_range(99, 0) < req_ready_pct;
    job.start_ready   <= $urandom_range(99, 0) < start_ready_pct;

    // Posting, phases and reset
    case (phase)
      PH_RANDOM: begin
        if ($urandom_range(3, 0) == 0) begin
          t = $urandom_range(TENANTS - 1, 0);
          if (ring_has_room(t)) begin
            if (resets_done > 0 && directed_next < MU_COUNT) begin
              post_job(t, mutation_e'(directed_next), MU_NONE, 1'b0, 1'b1);
              directed_next++;
            end else if (resets_done > 0 && directed_pair < MU_SHIFT) begin
              post_pair(t, mutation_e'(directed_pair));
              directed_pair++;
            end else begin
              int roll;
              roll = $urandom_range(99, 0);
              if (roll < 60) begin
                post_job(t, MU_NONE, MU_NONE, 1'b0);
              end else if (roll < 80) begin
                post_job(t, mutation_e'($urandom_range(MU_COUNT - 1, 1)), MU_NONE, 1'b0);
              end else if (roll < 93) begin
                post_job(t, mutation_e'($urandom_range(MU_COUNT - 1, 1)),
                         mutation_e'($urandom_range(MU_COUNT - 1, 1)), 1'b0);
              end else begin
                post_job(t, mutation_e'($urandom_range(MU_COUNT - 1, 0)), MU_NONE, 1'b1);
              end
            end
          end
        end
        if ($urandom_range(499, 0) == 0) begin
          t = $urandom_range(TENANTS - 1, 0);
          enable_bit[t] = !enable_bit[t] || $urandom_range(1, 0) == 0;
          hold_bit[t] = $urandom_range(3, 0) == 0;
          cpl_cap[t] = $urandom_range(3, 0);
        end
        if (resets_done == 0 && posted_total == reset_at) begin
          do_reset();
          return;
        end
        if (posted_total >= random_jobs) begin
          phase = PH_DRAIN;
          for (int u = 0; u < TENANTS; u++) begin
            enable_bit[u] = 1'b1;
            hold_bit[u]   = 1'b0;
            if (cpl_cap[u] == 0) cpl_cap[u] = 1;
          end
        end
      end
      PH_DRAIN: begin
        if (all_quiet()) begin
          phase = PH_THROUGHPUT;
          setup_tenants(1'b1);
          lat_min = 256;
          lat_max = 256;
          beat_pct = 100;
          req_ready_pct = 100;
          start_ready_pct = 100;
          free_delay_max = 1;
          for (int u = 0; u < 8; u++) begin
            for (int j = 0; j < 8; j++) post_throughput_job(u);
          end
        end
      end
      PH_THROUGHPUT: begin
        if (all_quiet()) phase = PH_DONE;
      end
      PH_DONE: finish();
      default: ;
    endcase

    // Ring inputs for the next cycle
    pending_q = ring.pending;
    room_q = ring.cpl_room;
    enable_q = cfg.enable;
    hold_q = ctrl.hold;
    drive_ring();
    for (int u = 0; u < TENANTS; u++) begin
      elig[u] = ring_head[u] != ring_tail[u] && reserved[u] < cpl_cap[u] && enable_bit[u] &&
          !hold_bit[u] && !active[u] && count_busy(u) < SLOTS;
      if (elig[u]) begin
        solid_count[u]++;
      end else begin
        solid_count[u] = 0;
        for (int v = 0; v < TENANTS; v++) passed[u][v] = 1'b0;
      end
    end
  endtask

  // A valid eight-layer job without errors
  task automatic post_throughput_job(int t);
    expect_t e;
    logic [39:0] entry_addr, model_base;
    beat_t jd, hdr;
    layer_bits_t lay[8];
    forever begin
      void'(build_job(t, MU_NONE, MU_NONE, 1'b0, e, entry_addr, jd, hdr, lay, model_base));
      if (e.status == ST_OK && e.layers == 8) break;
    end
    mem[longint'(entry_addr>>6)] = jd;
    mem[longint'(model_base>>6)] = hdr;
    for (int i = 0; i < 8; i++) begin
      mem[longint'(model_base>>6)+1+2*i] = lay[i][511:0];
      mem[longint'(model_base>>6)+2+2*i] = lay[i][1023:512];
    end
    posted[t].push_back(e);
    ring_tail[t] = (ring_tail[t] + 1) % ring_size[t];
  endtask

  // Block reset in mid-traffic: the ring indices restart with the block
  task automatic do_reset();
    rst_n <= 1'b0;
    desc_rd.beat_valid <= 1'b0;
    job.free_valid <= 1'b0;
    desc.rd_valid <= 1'b0;
    clear_model();
    setup_tenants(1'b0);
    drive_ring();
    resets_done++;
    fork
      begin
        repeat (2) @(posedge clk);
        if (ring.take_valid || desc_rd.req_valid || job.start_valid || ring.advance_valid ||
            desc.rd_data_valid) begin
          fail("outputs active in reset");
        end
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
  endtask

  task automatic finish();
    int  missing;
    real rate;
    missing = 0;
    $display("job_fetch: %0d jobs started (%0d ok, %0d after reset), %0d table entries checked",
             started, started_ok, started_after_reset, entries_checked);
    $display("job_fetch: %0d of %0d directed cases checked", directed_checked, directed_posted);
    $display(
        "job_fetch: entries checked with one cell %0d, odd cells %0d, one FC row %0d, one projection row %0d, odd projection %0d",
        one_cell_seen, odd_cells_seen, one_row_fc_seen, one_proj_seen, odd_proj_seen);
    if (one_cell_seen == 0 || odd_cells_seen == 0 || one_row_fc_seen == 0 || one_proj_seen == 0 ||
        odd_proj_seen == 0)
      fail("a shape that splits unevenly over the engines was never checked");
    // The model's charge of the reference step of the Scheduling section
    if (LANES == 16 && STREAMS == 64 && ref_charge(int'(LT_PLSTM), 1024, 512, 256, 256) != 36864)
      fail("reference step not charged 36,864 by the model");
    if (directed_checked != directed_posted) fail("directed cases lost");
    $display("job_fetch: %0d round-robin checks, %0d stream-group holds, at most %0d fetches",
             rr_checks, holds_seen, max_fetches);
    for (int f = 0; f < 256; f++) begin
      if (f == FLD_NONE || f == FLD_RESERVED) continue;
      if (f == FLD_RESET_MASK && STREAMS == 64) continue;
      if (field_e'(f) inside {FLD_FRAMES, FLD_ACTIVE, FLD_MODEL_PTR, FLD_INPUT_PTR,
                              FLD_OUTPUT_PTR, FLD_STATE_PTR, FLD_SCRATCH_PTR, FLD_RESET_MASK,
                              FLD_MAGIC, FLD_LAYERS, FLD_TYPE, FLD_IN_WIDTH, FLD_CELLS, FLD_PROJ,
                              FLD_KX, FLD_KH, FLD_KP, FLD_CHAIN, FLD_GATE_WPTR, FLD_GATE_BPTR,
                              FLD_PROJ_WPTR, FLD_PROJ_BPTR, FLD_SHIFT}) begin
        if (field_seen[f] == 0) begin
          fail($sformatf("field code %02x never reported", f));
        end
      end
    end
    for (int r = 0; r < 3; r++) begin
      for (int k = 0; k < 2; k++) begin
        if (err_seen[r][k] == 0)
          fail($sformatf("no %s error on read %0d", k ? "bus" : "window", r));
      end
    end
    if (holds_seen == 0) fail("no stream-group hold exercised");
    if (max_fetches < 2) fail("fetches never overlapped");
    if (rr_checks == 0) fail("round robin never checked");
    if (started_after_reset == 0) fail("nothing started after the reset");
    if (thr_jobs != 64) fail($sformatf("%0d of 64 throughput jobs", thr_jobs));
    rate = real'(thr_jobs) * 900.0 / real'(thr_last_start - thr_first_take);
    $display(
        "job_fetch: throughput %0d jobs of 8 layers in %0d cycles at latency 256, %0.2f per 900 cycles, latency mean %0d max %0d",
        thr_jobs, thr_last_start - thr_first_take, rate, int'(thr_latency_sum / thr_jobs),
        thr_latency_max);
    if (rate < 2.0) fail("fewer than two jobs per 900 cycles");
    if (errors != 0) $fatal(1, "job_fetch: %0d errors", errors);
    $display("PASS job_fetch");
    $finish;
  endtask

endmodule
