// Bit-exact job model on a memory image
package bnp_ref_pkg;
  import bnp_tb_pkg::*;
  import bnp_arith_pkg::*;

  localparam int LSTM = 0;
  localparam int PLSTM = 1;
  localparam int GRU = 2;
  localparam int FC = 3;

  localparam int ACT_NONE = 0;
  localparam int ACT_RELU = 1;
  localparam int ACT_SIGMOID = 2;
  localparam int ACT_TANH = 3;

  localparam int ST_OK = 0;
  localparam int ST_DESC = 1;
  localparam int ST_WINDOW = 2;
  localparam int ST_BUS = 3;
  localparam int ST_FORMAT = 4;
  localparam int ST_ABORTED = 5;

  localparam int ENGINES = 2;
  localparam int QUANTUM_RESET = 36_864;

  localparam int OUT_RQ = 9;
  localparam int PROJ_RQ = 8;
  localparam longint unsigned POINTER_LIMIT = 64'h100_0000_0000;

  typedef struct {
    int kind;
    int reserved_type;
    int gate_fmt;
    int proj_fmt;
    int fc_act;
    int width_in;
    int cells;
    int proj;
    int k_x;
    int k_h;
    int k_p;
    addr_t gate_wptr;
    addr_t gate_bptr;
    addr_t proj_wptr;
    addr_t proj_bptr;
    longint mult[10];
    int shift[10];
  } layer_t;

  typedef struct {
    int unsigned job_id;
    int group;
    int frames;
    longint unsigned active;
    longint unsigned reset;
    addr_t model_ptr;
    addr_t input_ptr;
    addr_t output_ptr;
    addr_t state_ptr;
    addr_t scratch_ptr;
    int unsigned magic;
    int layers;
  } job_t;

  // Bytes of a job that one AXI client reads or writes. Cell spans hold 128-byte cell records,
  // every other span 64-byte column records or records that are not per stream.
  typedef struct {
    addr_t first;
    longint bytes;
    int client;
    bit write;
    bit cells;
  } region_t;

  // Addresses of one layer in the job's memory regions. x_frame and out_frame are the bytes of
  // one frame, x_bytes and out_bytes those of every frame of the job.
  typedef struct {
    addr_t x_base;
    longint x_frame;
    longint x_bytes;
    addr_t h_base;
    longint h_bytes;
    addr_t c_base;
    longint c_bytes;
    addr_t out_base;
    longint out_frame;
    longint out_bytes;
  } layout_t;

  // Decoded matrix, row-major, k entries per row
  class bnp_matrix;
    int rows;
    int k;
    int column[];
    int value[];
  endclass

  class bnp_ref_model;
    int lanes;
    int streams;
    int max_cols;
    bnp_mem_image image;
    range_t written[$];
    longint charge;

    // Read faults of the tenant whose job runs next. With windows given, a weight or bias span
    // outside all of them is denied; a span touching a bus-error range draws SLVERR.
    range_t windows[$];
    range_t bus_errors[$];

    function new(int lanes, int streams, bnp_mem_image image);
      this.lanes = lanes;
      this.streams = streams;
      this.max_cols = 64 * lanes;
      this.image = image;
    endfunction

    // Widths by type
    function automatic int recurrent_width(layer_t layer);
      case (layer.kind)
        LSTM, GRU: return layer.cells;
        PLSTM: return layer.proj;
        default: return 0;
      endcase
    endfunction

    function automatic int output_width(layer_t layer);
      return layer.kind == PLSTM ? layer.proj : layer.cells;
    endfunction

    function automatic int cell_records(layer_t layer);
      return layer.kind == FC ? 0 : layer.cells;
    endfunction

    function automatic int gates(layer_t layer);
      case (layer.kind)
        LSTM, PLSTM: return 4;
        GRU: return 3;
        default: return 1;
      endcase
    endfunction

    // Descriptor parsing
    function automatic job_t read_job(addr_t desc);
      job_t job;
      job.job_id = int'(image.read_le(desc, 4));
      job.group = int'(image.read_le(desc + 4, 2));
      job.frames = int'(image.read_le(desc + 6, 1));
      job.active = image.read_le(desc + 8, 8);
      job.reset = image.read_le(desc + 16, 8);
      job.model_ptr = image.read_le(desc + 24, 8);
      job.input_ptr = image.read_le(desc + 32, 8);
      job.output_ptr = image.read_le(desc + 40, 8);
      job.state_ptr = image.read_le(desc + 48, 8);
      job.scratch_ptr = image.read_le(desc + 56, 8);
      job.magic = 0;
      job.layers = 0;
      return job;
    endfunction

    function automatic layer_t read_layer(addr_t base);
      layer_t layer;
      int type_fmt = int'(image.read_le(base, 1));
      layer.kind = type_fmt & 3;
      layer.reserved_type = (type_fmt >> 2) & 3;
      layer.gate_fmt = (type_fmt >> 4) & 1;
      layer.proj_fmt = (type_fmt >> 5) & 1;
      layer.fc_act = (type_fmt >> 6) & 3;
      layer.width_in = int'(image.read_le(base + 2, 2));
      layer.cells = int'(image.read_le(base + 4, 2));
      layer.proj = int'(image.read_le(base + 6, 2));
      layer.k_x = int'(image.read_le(base + 8, 2));
      layer.k_h = int'(image.read_le(base + 10, 2));
      layer.k_p = int'(image.read_le(base + 12, 2));
      layer.gate_wptr = image.read_le(base + 16, 8);
      layer.gate_bptr = image.read_le(base + 24, 8);
      layer.proj_wptr = image.read_le(base + 32, 8);
      layer.proj_bptr = image.read_le(base + 40, 8);
      for (int index = 0; index < 10; index++) begin
        longint unsigned pair = image.read_le(base + 48 + addr_t'(4 * index), 4);
        layer.mult[index] = longint'(pair & 16'hFFFF);
        layer.shift[index] = int'((pair >> 16) & 6'h3F);
      end
      return layer;
    endfunction

    function automatic bit pointer_bad(addr_t value);
      return value[5:0] != 0 || value >= POINTER_LIMIT;
    endfunction

    function automatic bit multiple_bad(int value);
      return value % lanes != 0;
    endfunction

    // First failing field in table order, or zero
    function automatic int validate(job_t job, layer_t layers[$], output int failing_layer);
      int previous_out = 0;
      failing_layer = 0;
      if (job.frames < 1 || job.frames > 64) return 'h01;
      if (job.active == 0 || (streams < 64 && (job.active >> streams) != 0)) return 'h02;
      if (streams < 64 && (job.reset >> streams) != 0) return 'h08;
      if (pointer_bad(job.model_ptr)) return 'h03;
      if (pointer_bad(job.input_ptr)) return 'h04;
      if (pointer_bad(job.output_ptr)) return 'h05;
      if (pointer_bad(job.state_ptr)) return 'h06;
      if (pointer_bad(job.scratch_ptr)) return 'h07;
      if (job.magic != 32'h4D50_4E42) return 'h10;
      if (job.layers < 1 || job.layers > 8) return 'h11;
      foreach (layers[index]) begin
        layer_t layer = layers[index];
        int recurrent = recurrent_width(layer);
        failing_layer = index;
        if (layer.reserved_type != 0) return 'h20;
        if (index == 0 && (layer.width_in == 0 || multiple_bad(layer.width_in))) return 'h21;
        if (layer.cells == 0 || layer.cells * gates(layer) > 4096 || (layer.kind == PLSTM && layer.cells > max_cols)) begin
          return 'h22;
        end
        if (layer.kind == PLSTM) begin
          if (layer.proj == 0 || layer.proj > 4096) return 'h23;
        end else if (layer.proj != 0) begin
          return 'h23;
        end
        if (layer.width_in + recurrent > max_cols) return 'h21;
        if (multiple_bad(layer.k_x) || layer.k_x > layer.width_in) return 'h24;
        if (multiple_bad(layer.k_h) || layer.k_h > recurrent || layer.k_x + layer.k_h == 0) return 'h25;
        if (layer.kind == PLSTM) begin
          if (layer.k_p == 0 || multiple_bad(layer.k_p) || layer.k_p > layer.cells) return 'h26;
        end else if (layer.k_p != 0) begin
          return 'h26;
        end
        if (index > 0 && layer.width_in != previous_out) return 'h27;
        if (pointer_bad(layer.gate_wptr)) return 'h28;
        if (pointer_bad(layer.gate_bptr)) return 'h29;
        if (layer.kind == PLSTM && pointer_bad(layer.proj_wptr)) return 'h2A;
        if (layer.kind == PLSTM && pointer_bad(layer.proj_bptr)) return 'h2B;
        if (shift_bad(layer)) return 'h2C;
        previous_out = output_width(layer);
      end
      failing_layer = 0;
      return 0;
    endfunction

    function automatic bit shift_bad(layer_t layer);
      bit bad = 0;
      case (layer.kind)
        LSTM, PLSTM: begin
          for (int index = 0; index < 8; index++) bad |= layer.shift[index] > 47;
          bad |= layer.shift[OUT_RQ] > 47;
          if (layer.kind == PLSTM) bad |= layer.shift[PROJ_RQ] > 47;
        end
        GRU: begin
          for (int index = 0; index < 6; index++) bad |= layer.shift[index] > 47;
          bad |= layer.shift[OUT_RQ] > 47;
        end
        default: begin
          bad = layer.shift[0] > 47;
          if (layer.fc_act == ACT_SIGMOID || layer.fc_act == ACT_TANH) bad |= layer.shift[OUT_RQ] > 47;
        end
      endcase
      return bad;
    endfunction

    // Weight groups of a matrix, with the row checks; returns 0 on a format fault
    function automatic bit decode(addr_t pointer, int fmt, int rows, int k_x, int k, int x_limit, int limit,
                                  bnp_matrix matrix);
      int per_row = k / lanes;
      int per_beat = fmt == 0 ? 512 / (16 * lanes) : 480 / (10 * lanes);
      int groups = rows * per_row;
      line_t beat;
      matrix.rows = rows;
      matrix.k = k;
      matrix.column = new[rows * k];
      matrix.value = new[rows * k];
      for (int group = 0; group < groups; group++) begin
        int slot = group % per_beat;
        int position = group % per_row;
        int row = group / per_row;
        bit eor;
        bit input_part = position < k_x / lanes;
        if (slot == 0) begin
          beat = image.get_line((pointer >> 6) + addr_t'(group / per_beat));
          if (fmt != 0 && (beat >> (480 + per_beat)) != 0) return 0;
        end
        if (fmt == 0) begin
          eor = beat[16*lanes*slot+15];
        end else begin
          eor = beat[480+slot];
        end
        if (eor != (position == per_row - 1)) return 0;
        for (int lane = 0; lane < lanes; lane++) begin
          int offset;
          int value;
          int column;
          if (fmt == 0) begin
            bit [15:0] entry = beat[16*(lanes*slot+lane)+:16];
            if (entry[14] || (lane != 0 && entry[15])) return 0;
            value = int'($signed(entry[7:0]));
            offset = int'(entry[13:8]);
          end else begin
            bit [9:0] entry = beat[10*(lanes*slot+lane)+:10];
            value = int'($signed(entry[3:0]));
            offset = int'(entry[9:4]);
          end
          column = offset * lanes + lane;
          if (input_part ? column >= x_limit : (column < x_limit || column >= limit)) return 0;
          matrix.column[row*k+position*lanes+lane] = column;
          matrix.value[row*k+position*lanes+lane] = value;
        end
      end
      return 1;
    endfunction

    // Row sums of one row for every stream
    function automatic void row_sums(bnp_matrix matrix, int row, int k_x, ref longint operand[],
                                     ref longint sum_x[64], ref longint sum_h[64]);
      for (int stream = 0; stream < 64; stream++) begin
        sum_x[stream] = 0;
        sum_h[stream] = 0;
      end
      for (int entry = 0; entry < matrix.k; entry++) begin
        longint weight = longint'(matrix.value[row*matrix.k+entry]);
        int base = matrix.column[row*matrix.k+entry] * 64;
        if (weight == 0) continue;
        if (entry < k_x) begin
          for (int stream = 0; stream < streams; stream++) sum_x[stream] += weight * operand[base+stream];
        end else begin
          for (int stream = 0; stream < streams; stream++) sum_h[stream] += weight * operand[base+stream];
        end
      end
    endfunction

    function automatic void write_column(addr_t addr, ref longint value[], input int column, longint unsigned active);
      for (int stream = 0; stream < streams; stream++) begin
        if (active[stream]) image.set_byte(addr + addr_t'(stream), byte'(value[column*64+stream]));
      end
    endfunction

    function automatic void write_cell(addr_t addr, ref longint value[], input int cell_index, longint unsigned active);
      for (int stream = 0; stream < streams; stream++) begin
        if (active[stream]) image.write_le(addr + addr_t'(2 * stream), 2, longint'(value[cell_index*64+stream]));
      end
    endfunction

    function automatic void add_range(addr_t first, longint unsigned bytes);
      range_t span;
      span.first = first;
      span.last = first + bytes;
      if (bytes != 0) written.push_back(span);
    endfunction

    // Bytes read for a matrix's weight groups and for its bias array, whole beats
    function automatic longint weight_span(int fmt, int rows, int k);
      longint groups = longint'(rows) * longint'(k / lanes);
      longint per_beat = fmt == 0 ? 512 / (16 * lanes) : 480 / (10 * lanes);
      return 64 * ((groups + per_beat - 1) / per_beat);
    endfunction

    function automatic longint bias_span(int rows);
      return 64 * ((longint'(rows) + 7) / 8);
    endfunction

    // The firewall checks each burst, and no burst crosses a 4 KB boundary, so a span passes when
    // every 4 KB piece of it lies in one window. A window edge inside a piece leaves the outcome to
    // the burst split, which the model takes as a denial.
    function automatic bit span_denied(addr_t first, longint bytes);
      addr_t stop = first + addr_t'(bytes);
      if (windows.size() == 0) return 0;
      for (addr_t piece = first; piece < stop;) begin
        addr_t piece_end = ((piece >> 12) + 1) << 12;
        bit covered = 0;
        if (piece_end > stop) piece_end = stop;
        foreach (windows[index]) begin
          if (piece >= windows[index].first && piece_end <= windows[index].last) covered = 1;
        end
        if (!covered) return 1;
        piece = piece_end;
      end
      return 0;
    endfunction

    function automatic bit span_failed(addr_t first, longint bytes);
      foreach (bus_errors[index]) begin
        if (first < bus_errors[index].last && first + addr_t'(bytes) > bus_errors[index].first) return 1;
      end
      return 0;
    endfunction

    // Status of the reads of one layer's matrices, window denial ahead of a bus error
    function automatic int read_fault(layer_t layer);
      region_t spans[$];
      weight_regions(layer, spans);
      foreach (spans[index]) if (span_denied(spans[index].first, spans[index].bytes)) return ST_WINDOW;
      foreach (spans[index]) if (span_failed(spans[index].first, spans[index].bytes)) return ST_BUS;
      return ST_OK;
    endfunction

    // Array cycles of one step of a matrix. Its units (cells of a gate matrix, rows of an FC or
    // projection matrix) are dealt to the engines in turn, so the engine with the most units sets
    // the time.
    function automatic longint matrix_charge(int units, int rows_per_unit, int k);
      int per_group = k / lanes;
      int per_stream = streams / (streams < 16 ? streams : 16);
      longint engine_units = (longint'(units) + ENGINES - 1) / ENGINES;
      return engine_units * longint'(rows_per_unit) * longint'(per_group > per_stream ? per_group : per_stream);
    endfunction

    function automatic longint step_charge(layer_t layer);
      longint total = matrix_charge(layer.cells, gates(layer), layer.k_x + layer.k_h);
      if (layer.kind == PLSTM) total += matrix_charge(layer.proj, 1, layer.k_p);
      return total;
    endfunction

    function automatic void add_region(ref region_t regions[$], input addr_t first, input longint bytes,
                                       input int client, input bit write = 0, input bit cells = 0);
      region_t region;
      region.first = first;
      region.bytes = bytes;
      region.client = client;
      region.write = write;
      region.cells = cells;
      if (bytes > 0) regions.push_back(region);
    endfunction

    // Weight groups and bias arrays of a layer, gate matrix first
    function automatic void weight_regions(layer_t layer, ref region_t regions[$]);
      int rows = layer.cells * gates(layer);
      add_region(regions, layer.gate_wptr, weight_span(layer.gate_fmt, rows, layer.k_x + layer.k_h), 1);
      add_region(regions, layer.gate_bptr, bias_span(rows), 2);
      if (layer.kind == PLSTM) begin
        add_region(regions, layer.proj_wptr, weight_span(layer.proj_fmt, layer.proj, layer.k_p), 1);
        add_region(regions, layer.proj_bptr, bias_span(layer.proj), 2);
      end
    endfunction

    // Layer bases and spans in the state, scratch and output regions
    function automatic void job_layout(job_t job, layer_t layers[$], ref layout_t layout[$]);
      addr_t state = job.state_ptr;
      addr_t scratch = job.scratch_ptr;
      layout.delete();
      foreach (layers[index]) begin
        layout_t place;
        place.x_base = index == 0 ? job.input_ptr : layout[index-1].out_base;
        place.x_frame = 64 * longint'(layers[index].width_in);
        place.x_bytes = longint'(job.frames) * place.x_frame;
        place.h_base = state;
        place.h_bytes = 64 * longint'(recurrent_width(layers[index]));
        place.c_base = place.h_base + addr_t'(place.h_bytes);
        place.c_bytes = 128 * longint'(cell_records(layers[index]));
        place.out_base = index == layers.size() - 1 ? job.output_ptr : scratch;
        place.out_frame = 64 * longint'(output_width(layers[index]));
        place.out_bytes = longint'(job.frames) * place.out_frame;
        layout.push_back(place);
        state = place.c_base + addr_t'(place.c_bytes);
        scratch += addr_t'(place.out_bytes);
      end
    endfunction

    // Regions of the job at desc by AXI client, from the record layouts and the memory regions
    // of a job. A job that fails validation gets its model header and layer descriptors only.
    function automatic void job_regions(addr_t desc, ref region_t regions[$], output longint unsigned active);
      job_t job = read_job(desc);
      layer_t layers[$];
      layout_t layout[$];
      int failing_layer;
      active = job.active;
      if (pointer_bad(job.model_ptr)) return;
      job.magic = int'(image.read_le(job.model_ptr, 4));
      job.layers = int'(image.read_le(job.model_ptr + 8, 1));
      if (job.layers < 1 || job.layers > 8) begin
        add_region(regions, job.model_ptr, 64, 0);
        return;
      end
      add_region(regions, job.model_ptr, 64 + 128 * job.layers, 0);
      for (int index = 0; index < job.layers; index++) begin
        layers.push_back(read_layer(job.model_ptr + 64 + addr_t'(128 * index)));
      end
      if (validate(job, layers, failing_layer) != 0) return;

      job_layout(job, layers, layout);
      foreach (layers[index]) begin
        layout_t place = layout[index];
        weight_regions(layers[index], regions);
        add_region(regions, place.x_base, place.x_bytes, 3);
        add_region(regions, place.h_base, place.h_bytes, 3);
        add_region(regions, place.h_base, place.h_bytes, 5, 1);
        add_region(regions, place.c_base, place.c_bytes, 4, 0, 1);
        add_region(regions, place.c_base, place.c_bytes, 5, 1, 1);
        add_region(regions, place.out_base, place.out_bytes, 5, 1);
      end
    endfunction

    // Runs a job in place on the image and returns its completion record
    function automatic cpl_t run_job(addr_t desc);
      cpl_t record;
      job_t job = read_job(desc);
      layer_t layers[$];
      bnp_matrix gate_matrix[$];
      bnp_matrix proj_matrix[$];
      layout_t layout[$];
      int code;
      int failing_layer;

      written.delete();
      charge = 0;
      record.job_id = job.job_id;
      record.status = ST_OK;
      record.field = 0;
      record.layer = 0;
      record.frame = 0;
      if (!pointer_bad(job.model_ptr)) begin
        job.magic = int'(image.read_le(job.model_ptr, 4));
        job.layers = int'(image.read_le(job.model_ptr + 8, 1));
        if (job.layers >= 1 && job.layers <= 8) begin
          for (int index = 0; index < job.layers; index++) begin
            layers.push_back(read_layer(job.model_ptr + 64 + addr_t'(128 * index)));
          end
        end
      end
      code = validate(job, layers, failing_layer);
      if (code != 0) begin
        record.status = ST_DESC;
        record.field = code;
        record.layer = failing_layer;
        return record;
      end

      // Read faults and row checks of every layer before any step. A faulty layer fails on its
      // first step, frame 0, because no step of it runs before that one.
      foreach (layers[index]) begin
        layer_t layer = layers[index];
        bnp_matrix gate = new;
        bnp_matrix proj = new;
        int recurrent = recurrent_width(layer);
        int fault = read_fault(layer);
        if (fault != ST_OK) begin
          record.status = fault;
          record.layer = index;
          return record;
        end
        if (!decode(layer.gate_wptr, layer.gate_fmt, layer.cells * gates(layer), layer.k_x, layer.k_x + layer.k_h,
                    layer.width_in, layer.width_in + recurrent, gate) ||
            (layer.kind == PLSTM &&
             !decode(layer.proj_wptr, layer.proj_fmt, layer.proj, layer.k_p, layer.k_p, layer.cells, layer.cells,
                     proj))) begin
          record.status = ST_FORMAT;
          record.layer = index;
          return record;
        end
        gate_matrix.push_back(gate);
        proj_matrix.push_back(proj);
      end

      // State spans, then output spans
      job_layout(job, layers, layout);
      foreach (layout[index]) add_range(layout[index].h_base, layout[index].h_bytes + layout[index].c_bytes);
      foreach (layout[index]) add_range(layout[index].out_base, layout[index].out_bytes);

      foreach (layers[index]) begin
        layer_t layer = layers[index];
        layout_t place = layout[index];
        charge += longint'(job.frames) * step_charge(layer);
        for (int frame = 0; frame < job.frames; frame++) begin
          run_step(job, layer, gate_matrix[index], proj_matrix[index], frame,
                   place.x_base + addr_t'(frame * place.x_frame), place.h_base, place.c_base,
                   place.out_base + addr_t'(frame * place.out_frame));
        end
      end
      return record;
    endfunction

    // One layer-step
    function automatic void run_step(job_t job, layer_t layer, bnp_matrix gate, bnp_matrix proj, int frame,
                                     addr_t x_addr, addr_t h_addr, addr_t c_addr, addr_t out_addr);
      int recurrent = recurrent_width(layer);
      int out_width = output_width(layer);
      int gate_count = gates(layer);
      longint operand[] = new[(layer.width_in + recurrent) * 64];
      longint cell_prev[] = new[cell_records(layer) * 64];
      longint cell_new[] = new[cell_records(layer) * 64];
      longint h_out[] = new[out_width * 64];
      longint m_t[] = new[layer.cells * 64];
      longint bias_x[];
      longint bias_h[];
      longint sum_x[64];
      longint sum_h[64];
      bit zero[64];
      int rows = layer.cells * gate_count;

      for (int stream = 0; stream < 64; stream++) zero[stream] = frame == 0 && job.reset[stream];

      // Operands and cell records
      for (int column = 0; column < layer.width_in; column++) begin
        for (int stream = 0; stream < 64; stream++) begin
          operand[column*64+stream] =
              longint'($signed(image.get_byte(x_addr + addr_t'(64 * column + stream))));
        end
      end
      for (int column = 0; column < recurrent; column++) begin
        for (int stream = 0; stream < 64; stream++) begin
          operand[(layer.width_in+column)*64+stream] =
              zero[stream] ? 0 : longint'($signed(image.get_byte(h_addr + addr_t'(64 * column + stream))));
        end
      end
      for (int cell_index = 0; cell_index < cell_records(layer); cell_index++) begin
        for (int stream = 0; stream < 64; stream++) begin
          cell_prev[cell_index*64+stream] =
              zero[stream] ? 0 : longint'($signed(16'(image.read_le(c_addr + addr_t'(128 * cell_index + 2 * stream), 2))));
        end
      end
      bias_x = new[rows];
      bias_h = new[rows];
      for (int row = 0; row < rows; row++) begin
        bias_x[row] = longint'($signed(32'(image.read_le(layer.gate_bptr + addr_t'(8 * row), 4))));
        bias_h[row] = longint'($signed(32'(image.read_le(layer.gate_bptr + addr_t'(8 * row + 4), 4))));
      end

      // FC rows
      if (layer.kind == FC) begin
        for (int row = 0; row < rows; row++) begin
          row_sums(gate, row, layer.k_x, operand, sum_x, sum_h);
          for (int stream = 0; stream < streams; stream++) begin
            longint scaled = rq(sat32(sum_x[stream] + bias_x[row]), layer.mult[0], layer.shift[0]);
            longint result;
            case (layer.fc_act)
              ACT_NONE: result = sat8(scaled);
              ACT_RELU: result = sat8(scaled) < 0 ? 0 : sat8(scaled);
              default: begin
                longint pre = sat_act(sat24(scaled));
                longint value = layer.fc_act == ACT_SIGMOID ? sigmoid(pre) : tanh(pre);
                result = sat8(rq(value, layer.mult[OUT_RQ], layer.shift[OUT_RQ]));
              end
            endcase
            h_out[row*64+stream] = result;
          end
        end
        for (int column = 0; column < out_width; column++) write_column(out_addr + addr_t'(64 * column), h_out, column, job.active);
        return;
      end

      // Gate rows cell by cell
      for (int cell_index = 0; cell_index < layer.cells; cell_index++) begin
        longint pre_x[4][64];
        longint pre_h[4][64];
        for (int gate_index = 0; gate_index < gate_count; gate_index++) begin
          int row = cell_index * gate_count + gate_index;
          row_sums(gate, row, layer.k_x, operand, sum_x, sum_h);
          for (int stream = 0; stream < streams; stream++) begin
            pre_x[gate_index][stream] =
                sat24(rq(sat32(sum_x[stream] + bias_x[row]), layer.mult[2*gate_index], layer.shift[2*gate_index]));
            pre_h[gate_index][stream] =
                sat24(rq(sat32(sum_h[stream] + bias_h[row]), layer.mult[2*gate_index+1], layer.shift[2*gate_index+1]));
          end
        end
        for (int stream = 0; stream < streams; stream++) begin
          longint h_value;
          if (layer.kind == GRU) begin
            longint r = sigmoid(sat_act(pre_x[0][stream] + pre_h[0][stream]));
            longint z = sigmoid(sat_act(pre_x[1][stream] + pre_h[1][stream]));
            longint n = tanh(sat_act(pre_x[2][stream] + sat24(rq(pre_h[2][stream], r, 14))));
            longint h_cell = sat_cell(rq(8 * z * cell_prev[cell_index*64+stream] + (16384 - z) * n, 1, 17));
            cell_new[cell_index*64+stream] = h_cell;
            h_out[cell_index*64+stream] = sat8(rq(h_cell, layer.mult[OUT_RQ], layer.shift[OUT_RQ]));
          end else begin
            longint i_gate = sigmoid(sat_act(pre_x[0][stream] + pre_h[0][stream]));
            longint f_gate = sigmoid(sat_act(pre_x[1][stream] + pre_h[1][stream]));
            longint g_gate = tanh(sat_act(pre_x[2][stream] + pre_h[2][stream]));
            longint o_gate = sigmoid(sat_act(pre_x[3][stream] + pre_h[3][stream]));
            longint c_value = sat_cell(rq(8 * f_gate * cell_prev[cell_index*64+stream] + i_gate * g_gate, 1, 17));
            longint c_tanh = tanh(sat_act(2 * c_value));
            longint h_q = rq(o_gate * c_tanh, 1, 14);
            cell_new[cell_index*64+stream] = c_value;
            h_value = sat8(rq(h_q, layer.mult[OUT_RQ], layer.shift[OUT_RQ]));
            if (layer.kind == PLSTM) m_t[cell_index*64+stream] = h_value;
            else h_out[cell_index*64+stream] = h_value;
          end
        end
      end

      // Projection rows over m_t
      if (layer.kind == PLSTM) begin
        for (int row = 0; row < layer.proj; row++) begin
          longint bias = longint'($signed(32'(image.read_le(layer.proj_bptr + addr_t'(8 * row), 4))));
          row_sums(proj, row, layer.k_p, m_t, sum_x, sum_h);
          for (int stream = 0; stream < streams; stream++) begin
            h_out[row*64+stream] = sat8(rq(sat32(sum_x[stream] + bias), layer.mult[PROJ_RQ], layer.shift[PROJ_RQ]));
          end
        end
      end

      // Write-back of active streams
      for (int column = 0; column < out_width; column++) begin
        write_column(out_addr + addr_t'(64 * column), h_out, column, job.active);
        write_column(h_addr + addr_t'(64 * column), h_out, column, job.active);
      end
      for (int cell_index = 0; cell_index < cell_records(layer); cell_index++) begin
        write_cell(c_addr + addr_t'(128 * cell_index), cell_new, cell_index, job.active);
      end
    endfunction
  endclass

endpackage
