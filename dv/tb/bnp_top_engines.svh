// Deal and column monitor of the two row engines, included once in tb_top after bnp_top_bench.svh

// Every group an engine takes must belong to its own units, which are dealt as u mod 2, and
// an engine takes its units in order, each whole (four rows i, f, g, o or three rows r, z, n
// of a gate matrix, one row of a projection or FC matrix). The row marked last must be the
// engine's final unit of the phase. A test sets deal_checks to apply these rules, and with
// deal_complete also checks, when an engine's MAC array reports a step done, that it took
// every unit dealt to it. Completeness is left to the tests without faults, because a killed
// step ends early.
//
// The columns each cell update hands to the state manager follow the same rules: its own
// units in order, the projection rows after the cells, the destinations the layer type
// writes, and last on its final column of the step. With deal_complete, every column must
// have been handed over when the state manager reports the step.
//
// The step protocol is followed on all nine step interfaces: every unit takes each command
// in the same cycle, reports exactly one done per command in command order, and a kill
// reaches the units of both engines in the same cycle.
bit deal_checks = 0;
bit deal_complete = 0;

initial begin
  if ($test$plusargs("deal_checks")) deal_checks = 1;
  if ($test$plusargs("deal_complete")) deal_complete = 1;
end

typedef struct {
  bit open;
  bit closed[2];
  longint order;
  int tenant;
  int layer;
  int frame;
  int ltype;
  int gate_fmt;
  int proj_fmt;
  int k;
  int k_p;
  int columns;
  int units[2];
  int taken[2][2];
  int current[2][2];
  int rows[2][2];
  bit last_seen[2][2];
  longint groups[2];
  int column_next[2][2];
  bit column_last_seen[2];
} deal_step_t;

deal_step_t deal_steps[bnp_pkg::STEP_TAGS];

// Steps that both engines have closed, in the order they closed, for the tests to read
deal_step_t deal_log[$];
longint deal_dispatches = 0;

// Totals over the run, for the tests' evidence lines
longint deal_groups[2] = '{0, 0};
longint deal_units[2] = '{0, 0};
longint deal_steps_checked = 0;
longint deal_errors = 0;

// Where each engine is: the tag, phase and unit of the last group it took
int deal_tag_now[2] = '{-1, -1};
int deal_phase_now[2] = '{-1, -1};
int deal_unit_now[2] = '{-1, -1};

// Steps whose columns the merge still takes, oldest first, and column totals
int merge_queue[$];
longint column_count[2] = '{0, 0};

// Tags each of the nine units has yet to report, in command order: operand buffer, decoder,
// state manager, then MAC array, activation unit and cell update of engine 0 and of engine 1
localparam int PROTOCOL_UNITS = 9;
string protocol_names[PROTOCOL_UNITS] = '{"operand buffer", "weight decoder", "state manager", "engine 0 MAC array",
                                          "engine 0 activation", "engine 0 cell update", "engine 1 MAC array",
                                          "engine 1 activation", "engine 1 cell update"};
int protocol_owed[PROTOCOL_UNITS][$];
longint protocol_dones = 0;
longint protocol_kills = 0;

function automatic int deal_rows_per_unit(int ltype, int phase);
  if (phase == int'(bnp_pkg::PH_PROJ)) return 1;
  case (ltype)
    int'(bnp_pkg::LT_GRU): return 3;
    int'(bnp_pkg::LT_FC): return 1;
    default: return 4;
  endcase
endfunction

function automatic void deal_fail(string what);
  deal_errors++;
  if (deal_errors <= 20) check(0, $sformatf("deal at cycle %0d: %s", cycle, what));
  else errors++;
endfunction

function automatic void deal_open(bnp_pkg::step_cmd_t cmd);
  deal_step_t step;
  step.open = 1;
  step.closed = '{0, 0};
  step.order = deal_dispatches++;
  step.tenant = int'(cmd.tenant);
  step.layer = int'(cmd.layer);
  step.frame = int'(cmd.frame);
  step.ltype = int'(cmd.ltype);
  step.gate_fmt = int'(cmd.gate_fmt);
  step.proj_fmt = int'(cmd.proj_fmt);
  step.k = int'(cmd.k_x) + int'(cmd.k_h);
  step.k_p = int'(cmd.k_p);
  step.columns = int'(cmd.in_width) + int'(cmd.rec_width);
  step.units[int'(bnp_pkg::PH_GATE)] = int'(cmd.cells);
  step.units[int'(bnp_pkg::PH_PROJ)] = cmd.ltype == bnp_pkg::LT_PLSTM ? int'(cmd.proj) : 0;
  for (int engine = 0; engine < 2; engine++) begin
    step.groups[engine] = 0;
    for (int phase = 0; phase < 2; phase++) begin
      step.taken[engine][phase] = 0;
      step.current[engine][phase] = -1;
      step.rows[engine][phase] = 0;
      step.last_seen[engine][phase] = 0;
      step.column_next[engine][phase] = engine;
    end
    step.column_last_seen[engine] = 0;
  end
  deal_steps[cmd.tag] = step;
  foreach (merge_queue[index]) begin
    if (merge_queue[index] == int'(cmd.tag)) begin
      merge_queue.delete(index);
      break;
    end
  end
  merge_queue.push_back(int'(cmd.tag));
endfunction

// The oldest column of the dealt order that no cell update has handed over yet: its step's
// tag and the engine that owes it, or -1 when every open step has all its columns
function automatic void merge_owed(output int tag, output int engine, output int unit);
  tag = -1;
  engine = -1;
  unit = -1;
  foreach (merge_queue[index]) begin
    int step_tag = merge_queue[index];
    for (int phase = 0; phase < 2; phase++) begin
      int first = deal_steps[step_tag].column_next[0][phase] < deal_steps[step_tag].column_next[1][phase] ?
          deal_steps[step_tag].column_next[0][phase] : deal_steps[step_tag].column_next[1][phase];
      if (first < deal_steps[step_tag].units[phase]) begin
        tag = step_tag;
        engine = first % 2;
        unit = first;
        return;
      end
    end
  end
endfunction

// The phase of a column from its destinations, -1 if the layer type writes no such set
function automatic int column_phase(int ltype, bit wr_h, bit wr_out, bit wr_c);
  case (ltype)
    int'(bnp_pkg::LT_PLSTM): begin
      if (!wr_h && !wr_out && wr_c) return int'(bnp_pkg::PH_GATE);
      if (wr_h && wr_out && !wr_c) return int'(bnp_pkg::PH_PROJ);
      return -1;
    end
    int'(bnp_pkg::LT_FC): return (!wr_h && wr_out && !wr_c) ? int'(bnp_pkg::PH_GATE) : -1;
    default: return (wr_h && wr_out && wr_c) ? int'(bnp_pkg::PH_GATE) : -1;
  endcase
endfunction

// A column handed from a cell update to the state manager
function automatic void deal_column(int engine, int tag, int index, bit wr_h, bit wr_out, bit wr_c, bit last);
  int phase;
  bit final_column;
  string where;
  column_count[engine]++;
  if (!deal_checks) return;
  where = $sformatf("column of engine %0d, tag %0d, unit %0d", engine, tag, index);
  if (!deal_steps[tag].open) begin
    deal_fail($sformatf("%s: column of a step that was never dispatched", where));
    return;
  end
  phase = column_phase(deal_steps[tag].ltype, wr_h, wr_out, wr_c);
  if (phase < 0) begin
    deal_fail($sformatf("%s: destinations h %0d, output %0d, c %0d for layer type %0d", where, wr_h, wr_out, wr_c,
                        deal_steps[tag].ltype));
    return;
  end
  if (deal_steps[tag].column_last_seen[engine]) deal_fail($sformatf("%s: column after the engine's last", where));
  if (phase == int'(bnp_pkg::PH_PROJ) && deal_steps[tag].column_next[engine][0] < deal_steps[tag].units[0]) begin
    deal_fail($sformatf("%s: projection column before cell %0d", where, deal_steps[tag].column_next[engine][0]));
  end
  if (index != deal_steps[tag].column_next[engine][phase] || index >= deal_steps[tag].units[phase]) begin
    deal_fail($sformatf("%s, phase %0d: unit %0d expected next, %0d in the phase", where, phase,
                        deal_steps[tag].column_next[engine][phase], deal_steps[tag].units[phase]));
  end
  deal_steps[tag].column_next[engine][phase] = index + 2;

  // The engine's final column is in its last phase with a unit of its own
  final_column = index + 2 >= deal_steps[tag].units[phase] &&
      (phase == int'(bnp_pkg::PH_PROJ) || deal_steps[tag].units[int'(bnp_pkg::PH_PROJ)] <= engine);
  if (last != final_column) begin
    deal_fail($sformatf("%s, phase %0d: last %0d, the engine's final column %0d", where, phase, last, final_column));
  end
  if (last) deal_steps[tag].column_last_seen[engine] = 1;
endfunction

// The state manager reports a step: every column of both engines must be in
function automatic void deal_state_done(int tag);
  foreach (merge_queue[index]) begin
    if (merge_queue[index] == tag) begin
      merge_queue.delete(index);
      break;
    end
  end
  if (!deal_checks || !deal_complete || !deal_steps[tag].open) return;
  for (int engine = 0; engine < 2; engine++) begin
    for (int phase = 0; phase < 2; phase++) begin
      int want = engine + 2 * ((deal_steps[tag].units[phase] + 1 - engine) / 2);
      if (deal_steps[tag].column_next[engine][phase] != want) begin
        deal_fail($sformatf("state done of tag %0d (tenant %0d layer %0d frame %0d): engine %0d, phase %0d at unit %0d of %0d",
                            tag, deal_steps[tag].tenant, deal_steps[tag].layer, deal_steps[tag].frame, engine, phase,
                            deal_steps[tag].column_next[engine][phase], deal_steps[tag].units[phase]));
      end
    end
  end
endfunction

function automatic void deal_group(int engine, bnp_pkg::wgroup_t group);
  int tag = int'(group.tag);
  int phase = int'(group.phase);
  int index = int'(group.row.index);
  int per_unit;
  int total;
  string where;
  deal_groups[engine]++;
  deal_tag_now[engine] = tag;
  deal_phase_now[engine] = phase;
  deal_unit_now[engine] = index;
  if (!deal_checks) return;
  where = $sformatf("engine %0d, tag %0d, phase %0d, unit %0d", engine, tag, phase, index);
  if (!deal_steps[tag].open) begin
    deal_fail($sformatf("%s: group of a step that was never dispatched", where));
    return;
  end
  deal_steps[tag].groups[engine]++;
  per_unit = deal_rows_per_unit(deal_steps[tag].ltype, phase);
  total = deal_steps[tag].units[phase];
  if (int'(group.row.tag) != tag) deal_fail($sformatf("%s: row tag %0d", where, group.row.tag));
  if (index % 2 != engine) deal_fail($sformatf("%s: unit of the other engine", where));
  if (index >= total) deal_fail($sformatf("%s: past the phase's %0d units", where, total));
  if (deal_steps[tag].last_seen[engine][phase]) deal_fail($sformatf("%s: group after the engine's last row", where));

  // A new unit starts with the first row of a cell or a row of its own
  if (deal_steps[tag].current[engine][phase] != index) begin
    int want = deal_steps[tag].current[engine][phase] < 0 ? engine : deal_steps[tag].current[engine][phase] + 2;
    if (deal_steps[tag].current[engine][phase] >= 0 && deal_steps[tag].rows[engine][phase] != per_unit) begin
      deal_fail($sformatf("%s: unit %0d left after %0d of %0d rows", where, deal_steps[tag].current[engine][phase],
                          deal_steps[tag].rows[engine][phase], per_unit));
    end
    if (index != want) deal_fail($sformatf("%s: unit %0d expected next", where, want));
    if (!group.sor) deal_fail($sformatf("%s: a unit opens without a start-of-row group", where));
    deal_steps[tag].current[engine][phase] = index;
    deal_steps[tag].rows[engine][phase] = 0;
  end
  if (per_unit > 1 && int'(group.row.gate) != deal_steps[tag].rows[engine][phase]) begin
    deal_fail($sformatf("%s: gate %0d where row %0d of the cell is due", where, group.row.gate,
                        deal_steps[tag].rows[engine][phase]));
  end
  if (deal_steps[tag].rows[engine][phase] >= per_unit) deal_fail($sformatf("%s: more than %0d rows", where, per_unit));

  // The end of a unit's final row completes the unit, and last marks the engine's final unit
  if (group.eor) begin
    deal_steps[tag].rows[engine][phase]++;
    if (deal_steps[tag].rows[engine][phase] == per_unit) begin
      deal_steps[tag].taken[engine][phase]++;
      deal_units[engine]++;
      if (group.row.last != (index + 2 >= total)) begin
        deal_fail($sformatf("%s: last is %0d on the final row of a unit, %0d units in the phase", where,
                            group.row.last, total));
      end
      if (group.row.last) deal_steps[tag].last_seen[engine][phase] = 1;
    end else if (group.row.last) begin
      deal_fail($sformatf("%s: last on row %0d of %0d", where, deal_steps[tag].rows[engine][phase], per_unit));
    end
  end
endfunction

// An engine's MAC array reports a step done: it must have taken each of its units
function automatic void deal_close(int engine, int tag);
  if (!deal_checks || !deal_complete || !deal_steps[tag].open) return;
  for (int phase = 0; phase < 2; phase++) begin
    int want = (deal_steps[tag].units[phase] + 1 - engine) / 2;
    if (deal_steps[tag].taken[engine][phase] != want) begin
      deal_fail($sformatf("engine %0d, tag %0d (tenant %0d layer %0d frame %0d), phase %0d: %0d of %0d units taken",
                          engine, tag, deal_steps[tag].tenant, deal_steps[tag].layer, deal_steps[tag].frame, phase,
                          deal_steps[tag].taken[engine][phase], want));
    end
  end
  deal_steps[tag].closed[engine] = 1;
  if (deal_steps[tag].closed[0] && deal_steps[tag].closed[1]) begin
    deal_steps_checked++;
    deal_log.push_back(deal_steps[tag]);
  end
endfunction

// Evidence line of a test that ran with deal_checks
function automatic void deal_report(string name);
  $display("%s: deal monitor saw %0d and %0d groups, %0d and %0d units, %0d and %0d columns, %0d done reports and %0d kills, %0d errors",
           name, deal_groups[0], deal_groups[1], deal_units[0], deal_units[1], column_count[0], column_count[1],
           protocol_dones, protocol_kills, deal_errors);
endfunction

// One cycle of the nine step interfaces
function automatic void protocol_cycle(bit [PROTOCOL_UNITS-1:0] taken, bit [PROTOCOL_UNITS-1:0][bnp_pkg::TAG_W-1:0] cmd_tag,
                                       bit [PROTOCOL_UNITS-1:0] done, bit [PROTOCOL_UNITS-1:0][bnp_pkg::TAG_W-1:0] done_tag,
                                       bit [PROTOCOL_UNITS-1:0] kill, bit [PROTOCOL_UNITS-1:0][bnp_pkg::TAG_W-1:0] kill_tag);
  if (!deal_checks) return;
  if (taken != '0 && taken != '1) deal_fail($sformatf("step command taken by units %b only", taken));
  for (int unit = 0; unit < PROTOCOL_UNITS; unit++) begin
    if (taken[unit]) begin
      if (cmd_tag[unit] != cmd_tag[0]) deal_fail($sformatf("%s takes tag %0d, the operand buffer %0d",
                                                           protocol_names[unit], cmd_tag[unit], cmd_tag[0]));
      protocol_owed[unit].push_back(int'(cmd_tag[unit]));
    end
    if (done[unit]) begin
      protocol_dones++;
      if (protocol_owed[unit].size() == 0) begin
        deal_fail($sformatf("%s reports tag %0d with no command outstanding", protocol_names[unit], done_tag[unit]));
      end else if (protocol_owed[unit][0] != int'(done_tag[unit])) begin
        deal_fail($sformatf("%s reports tag %0d, tag %0d is its oldest command", protocol_names[unit], done_tag[unit],
                            protocol_owed[unit][0]));
      end else begin
        void'(protocol_owed[unit].pop_front());
      end
    end
  end

  // Each engine unit sees the same kill as its counterpart in the other engine
  for (int unit = 3; unit < 6; unit++) begin
    if (kill[unit] != kill[unit+3] || (kill[unit] && kill_tag[unit] != kill_tag[unit+3])) begin
      deal_fail($sformatf("kill %0d of tag %0d at the %s, %0d of tag %0d at the %s", kill[unit], kill_tag[unit],
                          protocol_names[unit], kill[unit+3], kill_tag[unit+3], protocol_names[unit+3]));
    end
  end
  if (kill[3]) protocol_kills++;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (protocol_owed[unit]) protocol_owed[unit].delete();
  end else begin
    protocol_cycle({dut.step_cell[1].cmd_valid && dut.step_cell[1].cmd_ready,
                    dut.step_act[1].cmd_valid && dut.step_act[1].cmd_ready,
                    dut.step_mac[1].cmd_valid && dut.step_mac[1].cmd_ready,
                    dut.step_cell[0].cmd_valid && dut.step_cell[0].cmd_ready,
                    dut.step_act[0].cmd_valid && dut.step_act[0].cmd_ready,
                    dut.step_mac[0].cmd_valid && dut.step_mac[0].cmd_ready,
                    dut.step_state.cmd_valid && dut.step_state.cmd_ready,
                    dut.step_wdec.cmd_valid && dut.step_wdec.cmd_ready,
                    dut.step_opbuf.cmd_valid && dut.step_opbuf.cmd_ready},
                   {dut.step_cell[1].cmd.tag, dut.step_act[1].cmd.tag, dut.step_mac[1].cmd.tag,
                    dut.step_cell[0].cmd.tag, dut.step_act[0].cmd.tag, dut.step_mac[0].cmd.tag,
                    dut.step_state.cmd.tag, dut.step_wdec.cmd.tag, dut.step_opbuf.cmd.tag},
                   {dut.step_cell[1].done_valid, dut.step_act[1].done_valid, dut.step_mac[1].done_valid,
                    dut.step_cell[0].done_valid, dut.step_act[0].done_valid, dut.step_mac[0].done_valid,
                    dut.step_state.done_valid, dut.step_wdec.done_valid, dut.step_opbuf.done_valid},
                   {dut.step_cell[1].done_tag, dut.step_act[1].done_tag, dut.step_mac[1].done_tag,
                    dut.step_cell[0].done_tag, dut.step_act[0].done_tag, dut.step_mac[0].done_tag,
                    dut.step_state.done_tag, dut.step_wdec.done_tag, dut.step_opbuf.done_tag},
                   {dut.step_cell[1].kill_valid, dut.step_act[1].kill_valid, dut.step_mac[1].kill_valid,
                    dut.step_cell[0].kill_valid, dut.step_act[0].kill_valid, dut.step_mac[0].kill_valid,
                    dut.step_state.kill_valid, dut.step_wdec.kill_valid, dut.step_opbuf.kill_valid},
                   {dut.step_cell[1].kill_tag, dut.step_act[1].kill_tag, dut.step_mac[1].kill_tag,
                    dut.step_cell[0].kill_tag, dut.step_act[0].kill_tag, dut.step_mac[0].kill_tag,
                    dut.step_state.kill_tag, dut.step_wdec.kill_tag, dut.step_opbuf.kill_tag});
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (deal_steps[tag]) deal_steps[tag].open = 0;
    deal_tag_now = '{-1, -1};
    deal_phase_now = '{-1, -1};
    deal_unit_now = '{-1, -1};
    merge_queue.delete();
  end else begin
    if (dut.step_wdec.cmd_valid && dut.step_wdec.cmd_ready) deal_open(dut.step_wdec.cmd);
    if (dut.grp[0].valid && dut.grp[0].ready) deal_group(0, dut.grp[0].group);
    if (dut.grp[1].valid && dut.grp[1].ready) deal_group(1, dut.grp[1].group);
    if (dut.step_mac[0].done_valid) deal_close(0, int'(dut.step_mac[0].done_tag));
    if (dut.step_mac[1].done_valid) deal_close(1, int'(dut.step_mac[1].done_tag));
    if (dut.col_bus[0].valid && dut.col_bus[0].ready) begin
      deal_column(0, int'(dut.col_bus[0].tag), int'(dut.col_bus[0].col), dut.col_bus[0].wr_h, dut.col_bus[0].wr_out,
                  dut.col_bus[0].wr_c, dut.col_bus[0].last);
    end
    if (dut.col_bus[1].valid && dut.col_bus[1].ready) begin
      deal_column(1, int'(dut.col_bus[1].tag), int'(dut.col_bus[1].col), dut.col_bus[1].wr_h, dut.col_bus[1].wr_out,
                  dut.col_bus[1].wr_c, dut.col_bus[1].last);
    end
    if (dut.step_state.done_valid) deal_state_done(int'(dut.step_state.done_tag));
  end
end
