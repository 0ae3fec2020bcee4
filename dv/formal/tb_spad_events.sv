`include "smn_defs.vh"

module tb_spad_events;

  localparam SAW = `SMN_SPAD_AW;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [      1:0] push = '0;
  logic [2*SAW-1:0] push_addr = '0;
  logic             ev_ready = 1'b0;
  logic             watch = 1'b0;
  logic             watch_source = 1'b0;
  int               taken = 0;

  smn_spad_events_formal u_formal (.*);

  always #5 clk = !clk;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20000) begin
      @(negedge clk);
      for (int source = 0; source < 2; source++) begin
        push[source] = $urandom_range(2) == 0 && u_formal.count[source*2+:2] < 2;
        push_addr[source*SAW+:SAW] = SAW'($urandom_range(3));
      end
      ev_ready = $urandom_range(3) != 0;
      watch = $urandom_range(7) == 0;
      watch_source = $urandom_range(1);
      if (u_formal.ev_valid && ev_ready) taken++;
    end
    if (taken < 1000) $error("only %0d events were taken", taken);
    $display("PASS tb_spad_events");
    $finish;
  end

endmodule
