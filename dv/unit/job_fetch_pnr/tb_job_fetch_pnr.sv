// Job fetcher unit test at the pnr size
module tb_job_fetch_pnr;
  tb_job_fetch u_tb ();
endmodule
