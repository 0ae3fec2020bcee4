`include "smn_defs.vh"

module tb_errmgr;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic [               1:0] ev_valid = '0;
  logic [               5:0] ev_class = '0;
  logic [               1:0] ev_detail = '0;
  logic [               1:0] ev_word = '0;
  logic [`SMN_EV_DROP_W-1:0] ev_dropped = '0;
  logic [               7:0] cfg_retry_limit = 8'd2;
  logic [               2:0] cfg_watchdog_low = '0;
  logic                      sw_abort = 1'b0;
  logic                      sw_engine_reset = 1'b0;
  logic                      job_active = 1'b0;
  logic                      job_end = 1'b0;
  logic [               6:0] unit_idle = '1;
  logic                      sweep_done = 1'b1;
  logic                      erw_req_ready = 1'b0;
  logic                      retire_done = 1'b0;
  logic                      watch = 1'b0;
  logic [               1:0] watch_source = '0;
  logic                      retiring = 1'b0;
  int                        logged = 0;
  int                        retired = 0;

  smn_errmgr_formal u_formal (.*);

  always #5 clk = !clk;

  // a job stays active from its start until its retirement is done, and
  // an event is held until it is taken
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (40000) begin
      @(posedge clk);
      if (u_formal.flog_valid) logged++;
      if (u_formal.retire_valid) retiring = 1'b1;
      @(negedge clk);
      retire_done = retiring && !retire_done && $urandom_range(1);
      if (retire_done) begin
        retiring   = 1'b0;
        job_active = 1'b0;
        retired++;
      end else if (!job_active) begin
        job_active = $urandom_range(7) == 0;
      end
      job_end = job_active && $urandom_range(63) == 0;
      for (int source = 0; source < 2; source++) begin
        if (!ev_valid[source] || u_formal.ev_ready[source]) begin
          ev_valid[source] = $urandom_range(15) == 0;
          ev_class[source*3+:3] = 3'($urandom_range(4));
          ev_detail[source] = $urandom_range(1);
          ev_word[source] = $urandom_range(1);
        end
      end
      ev_dropped = ($urandom_range(255) == 0) ? 4'd1 : 4'd0;
      cfg_watchdog_low = ($urandom_range(3) == 0) ? 3'($urandom) : 3'd0;
      sw_abort = $urandom_range(511) == 0;
      sw_engine_reset = $urandom_range(1023) == 0;
      unit_idle = ($urandom_range(3) == 0) ? 7'($urandom) : '1;
      sweep_done = $urandom_range(3) != 0;
      erw_req_ready = $urandom_range(1);
      watch = $urandom_range(7) == 0;
      watch_source = 2'($urandom_range(2));
    end
    if (logged < 500 || retired < 50)
      $error("only %0d events logged and %0d jobs retired", logged, retired);
    $display("PASS tb_errmgr");
    $finish;
  end

endmodule
