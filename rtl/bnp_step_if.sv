// Step command, per-step done report and kill between the scheduler and one datapath unit
interface bnp_step_if;
  import bnp_pkg::*;

  logic cmd_valid;
  logic cmd_ready;
  step_cmd_t cmd;

  logic done_valid;
  logic [TAG_W-1:0] done_tag;
  status_e done_status;

  logic kill_valid;
  logic [TAG_W-1:0] kill_tag;

  modport sched(
      output cmd_valid,
      output cmd,
      input cmd_ready,
      input done_valid,
      input done_tag,
      input done_status,
      output kill_valid,
      output kill_tag
  );

  modport unit(
      input cmd_valid,
      input cmd,
      output cmd_ready,
      output done_valid,
      output done_tag,
      output done_status,
      input kill_valid,
      input kill_tag
  );

  modport monitor(
      input cmd_valid,
      input cmd,
      input cmd_ready,
      input done_valid,
      input done_tag,
      input done_status,
      input kill_valid,
      input kill_tag
  );
endinterface
