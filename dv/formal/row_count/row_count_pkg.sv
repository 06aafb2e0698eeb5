// Step fields kept by tag in the row count proofs, and the row sequence they give to
// one row engine: units u with u mod ENGINES = engine, in order
package row_count_pkg;
  import bnp_pkg::*;

  typedef struct packed {
    layer_type_e ltype;
    logic [K_W-1:0] gate_groups;
    logic [K_W-1:0] proj_groups;
    logic [ROW_W-1:0] gate_rows;
    logic [ROW_W-1:0] proj_rows;
    logic [ROW_W-1:0] cells;
    logic [ENGINE_W-1:0] engine;
  } fields_t;

  function automatic fields_t fields_of(input step_cmd_t cmd, input int engine = 0);
    fields_t result;
    result.ltype = cmd.ltype;
    result.gate_groups = (cmd.k_x + cmd.k_h) >> LANE_W;
    result.proj_groups = cmd.k_p >> LANE_W;
    result.gate_rows = cmd.gate_rows;
    result.proj_rows = ROW_W'(cmd.proj);
    result.cells = ROW_W'(cmd.cells);
    result.engine = ENGINE_W'(engine);
    return result;
  endfunction

  // The engine has a unit of a count, and a unit is the engine's last of it
  function automatic logic has_unit(input fields_t fields, input logic [ROW_W-1:0] count);
    return count > ROW_W'(fields.engine);
  endfunction

  function automatic logic last_unit(input logic [ROW_W-1:0] index, input logic [ROW_W-1:0] count);
    return (ROW_W + 1)'(index) + (ROW_W + 1)'(ENGINES) >= (ROW_W + 1)'(count);
  endfunction

  function automatic logic has_gate(input fields_t fields);
    return has_unit(fields, fields.cells);
  endfunction

  function automatic logic has_proj(input fields_t fields);
    return (fields.ltype == LT_PLSTM) && has_unit(fields, fields.proj_rows);
  endfunction

  // No unit of the step on this engine
  function automatic logic empty_of(input fields_t fields);
    return !has_gate(fields) && !has_proj(fields);
  endfunction

  function automatic logic own_unit(input fields_t fields, input logic [ROW_W-1:0] index);
    return (32'(index) % ENGINES) == 32'(fields.engine);
  endfunction

  function automatic logic [1:0] last_gate_of(input layer_type_e ltype);
    case (ltype)
      LT_LSTM, LT_PLSTM: return 2'd3;
      LT_GRU: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [K_W-1:0] groups_of(input fields_t fields, input row_meta_t meta);
    return (meta.kind == RK_PROJ) ? fields.proj_groups : fields.gate_groups;
  endfunction

  function automatic phase_e phase_of(input row_meta_t meta);
    return (meta.kind == RK_PROJ) ? PH_PROJ : PH_GATE;
  endfunction

  function automatic logic last_of(input fields_t fields, input row_meta_t meta);
    case (meta.kind)
      RK_GATE:
      return last_unit(meta.index, fields.cells) && (meta.gate == last_gate_of(fields.ltype));
      RK_FC: return last_unit(meta.index, fields.gate_rows);
      default: return last_unit(meta.index, fields.proj_rows);
    endcase
  endfunction

  // The engine's last row of the last matrix of a step in which it has rows
  function automatic logic final_of(input fields_t fields, input row_meta_t meta);
    return meta.last && ((meta.kind == RK_PROJ) || !has_proj(fields));
  endfunction

  function automatic row_meta_t first_row(input logic [TAG_W-1:0] tag, input fields_t fields,
                                          input logic proj);
    row_meta_t result;
    result.tag = tag;
    result.gate = '0;
    result.index = ROW_W'(fields.engine);
    result.kind = (proj || !has_gate(fields)) ?
        RK_PROJ : ((fields.ltype == LT_FC) ? RK_FC : RK_GATE);
    result.last = last_of(fields, result);
    return result;
  endfunction

  function automatic row_meta_t next_row(input fields_t fields, input row_meta_t meta);
    row_meta_t result;
    result = meta;
    if (meta.last) begin
      result.kind  = RK_PROJ;
      result.gate  = '0;
      result.index = ROW_W'(fields.engine);
    end else if ((meta.kind == RK_GATE) && (meta.gate != last_gate_of(fields.ltype))) begin
      result.gate = meta.gate + 1'b1;
    end else begin
      result.gate  = '0;
      result.index = meta.index + ROW_W'(ENGINES);
    end
    result.last = last_of(fields, result);
    return result;
  endfunction

  // A row the step can have
  function automatic logic row_ok(input fields_t fields, input row_meta_t meta);
    case (meta.kind)
      RK_GATE:
      return (fields.ltype != LT_FC) && (meta.gate <= last_gate_of(
          fields.ltype
      )) && (meta.index < fields.cells) && own_unit(
          fields, meta.index
      ) && (meta.last == last_of(
          fields, meta
      ));
      RK_FC:
      return (fields.ltype == LT_FC) && (meta.gate == '0) && (meta.index < fields.gate_rows) &&
          own_unit(
          fields, meta.index
      ) && (meta.last == last_of(
          fields, meta
      ));
      RK_PROJ:
      return (fields.ltype == LT_PLSTM) && (meta.gate == '0) && (meta.index < fields.proj_rows) &&
          own_unit(
          fields, meta.index
      ) && (meta.last == last_of(
          fields, meta
      ));
      default: return 1'b0;
    endcase
  endfunction

  // Fields of a step that passed the layer rules
  function automatic logic fields_ok(input fields_t fields);
    logic [ROW_W+1:0] rows;
    case (fields.ltype)
      LT_LSTM, LT_PLSTM: rows = (ROW_W + 2)'(fields.cells) << 2;
      LT_GRU: rows = ((ROW_W + 2)'(fields.cells) << 1) + (ROW_W + 2)'(fields.cells);
      default: rows = (ROW_W + 2)'(fields.cells);
    endcase
    return (fields.cells != '0) && (32'(fields.gate_rows) <= MAX_ROWS) &&
        (32'(fields.proj_rows) <= MAX_ROWS) && (fields.gate_groups != '0) &&
        (32'(fields.gate_groups) <= MAX_COLS / LANES) &&
        (32'(fields.proj_groups) <= MAX_COLS / LANES) &&
        ((ROW_W + 2)'(fields.gate_rows) == rows) &&
        ((fields.ltype == LT_PLSTM) ? ((fields.proj_rows != '0) && (fields.proj_groups != '0)) :
                                      ((fields.proj_rows == '0) && (fields.proj_groups == '0)));
  endfunction

  // Parts of the MAC array proof, each a task of its own
  localparam int PART_ALL = 0;
  localparam int PART_ROWS = 1;
  localparam int PART_QUEUE = 2;
  localparam int PART_SLOTS = 3;
  localparam int PART_FINAL = 4;
  localparam int PART_RUNS = 5;
  localparam int PART_ROW_CHAIN = 6;
  localparam int PART_GROUP_CHAIN = 7;
  localparam int PART_STAGES = 8;
  localparam int PART_PIPE = 9;
  localparam int PARTS = 10;

endpackage
