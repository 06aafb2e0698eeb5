// Step fields kept by tag in the row count proofs, and the row sequence they give
package row_count_pkg;
  import bnp_pkg::*;

  typedef struct packed {
    layer_type_e ltype;
    logic [K_W-1:0] gate_groups;
    logic [K_W-1:0] proj_groups;
    logic [ROW_W-1:0] gate_rows;
    logic [ROW_W-1:0] proj_rows;
    logic [ROW_W-1:0] cells;
  } fields_t;

  function automatic fields_t fields_of(input step_cmd_t cmd);
    fields_t result;
    result.ltype = cmd.ltype;
    result.gate_groups = (cmd.k_x + cmd.k_h) >> LANE_W;
    result.proj_groups = cmd.k_p >> LANE_W;
    result.gate_rows = cmd.gate_rows;
    result.proj_rows = ROW_W'(cmd.proj);
    result.cells = ROW_W'(cmd.cells);
    return result;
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
      return (meta.index == fields.cells - 1'b1) && (meta.gate == last_gate_of(fields.ltype));
      RK_FC: return meta.index == fields.gate_rows - 1'b1;
      default: return meta.index == fields.proj_rows - 1'b1;
    endcase
  endfunction

  // The last row of the last matrix of a step
  function automatic logic final_of(input fields_t fields, input row_meta_t meta);
    return meta.last && ((meta.kind == RK_PROJ) || (fields.ltype != LT_PLSTM));
  endfunction

  function automatic row_meta_t first_row(input logic [TAG_W-1:0] tag, input fields_t fields,
                                          input logic proj);
    row_meta_t result;
    result.tag   = tag;
    result.gate  = '0;
    result.index = '0;
    result.kind  = proj ? RK_PROJ : ((fields.ltype == LT_FC) ? RK_FC : RK_GATE);
    result.last  = last_of(fields, result);
    return result;
  endfunction

  function automatic row_meta_t next_row(input fields_t fields, input row_meta_t meta);
    row_meta_t result;
    result = meta;
    if (meta.last) begin
      result.kind  = RK_PROJ;
      result.gate  = '0;
      result.index = '0;
    end else if ((meta.kind == RK_GATE) && (meta.gate != last_gate_of(fields.ltype))) begin
      result.gate = meta.gate + 1'b1;
    end else begin
      result.gate  = '0;
      result.index = meta.index + 1'b1;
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
      )) && (meta.index < fields.cells) && (meta.last == last_of(
          fields, meta
      ));
      RK_FC:
      return (fields.ltype == LT_FC) && (meta.gate == '0) && (meta.index < fields.gate_rows) &&
          (meta.last == last_of(
          fields, meta
      ));
      RK_PROJ:
      return (fields.ltype == LT_PLSTM) && (meta.gate == '0) && (meta.index < fields.proj_rows) &&
          (meta.last == last_of(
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
