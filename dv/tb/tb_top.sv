// Top-level bench with the bodies that dv/tb/build_top lists; +test=<name> picks one
module tb_top;
  `include "bnp_top_bench.svh"
  `include "bnp_top_tasks.svh"
  `include "bnp_top_clients.svh"
  `include "bnp_top_rate.svh"
  `include "bnp_top_engines.svh"

  bnp_top_cov cov ();

  function automatic bit chosen(string name);
    string test = "";
    void'($value$plusargs("test=%s", test));
    return test == name;
  endfunction

  `include "bnp_top_bodies.svh"

  initial begin
    string test = "";
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test=<name> given");
    if (!(test inside {`BNP_TOP_TESTS})) $fatal(1, "no test named %s in this build", test);
  end
endmodule
