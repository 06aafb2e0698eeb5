// Tenant drain, abort and reset between containment and the units it steers
interface bnp_ctrl_if;
  import bnp_pkg::*;

  // Requests as written by software
  logic [TENANTS-1:0] drain_req;
  logic [TENANTS-1:0] abort_req;
  logic [TENANTS-1:0] reset_req;

  // Containment orders
  logic [TENANTS-1:0] hold;
  logic [TENANTS-1:0] abort;
  logic [TENANTS-1:0] silent;
  logic [TENANTS-1:0] clear;

  // Unit status
  logic [TENANTS-1:0] fetch_idle;
  logic [TENANTS-1:0] jobs_idle;
  logic [TENANTS-1:0] cpl_busy;

  // Containment status as read by software
  logic [TENANTS-1:0] drained;
  logic [TENANTS-1:0] halted;
  logic [TENANTS-1:0] in_reset;
  logic idle;
  logic quiet;
  logic wait_overrun;

  modport host(
      output drain_req,
      output abort_req,
      output reset_req,
      output cpl_busy,
      input clear,
      input drained,
      input halted,
      input in_reset,
      input idle,
      input quiet,
      input wait_overrun
  );
  modport contain(
      input drain_req,
      input abort_req,
      input reset_req,
      output hold,
      output abort,
      output silent,
      output clear,
      input fetch_idle,
      input jobs_idle,
      input cpl_busy,
      output drained,
      output halted,
      output in_reset,
      output idle,
      output quiet
  );
  modport fetch(input hold, input clear, output fetch_idle);
  modport sched(input abort, input silent, input clear, output jobs_idle, output wait_overrun);
endinterface
