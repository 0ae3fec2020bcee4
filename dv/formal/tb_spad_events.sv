`include "smn_defs.vh"

module tb_spad_events;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       grant = 1'b0;
  logic [7:0] lane_double = '0;
  logic       scrub_push = 1'b0;
  logic [5:0] push_lane = '0;
  logic [3:0] push_words = '0;
  logic [1:0] push_carry = '0;
  logic       ev_ready = 1'b0;
  logic       watch = 1'b0;
  logic       watch_source = 1'b0;
  int         taken = 0;
  int         wrapped = 0;

  smn_spad_events_formal u_formal (.*);

  always #5 clk = !clk;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20000) begin
      @(negedge clk);
      grant = $urandom_range(1) == 0 && u_formal.room;
      lane_double = $urandom_range(2) == 0 ? 8'($urandom) : '0;
      scrub_push = $urandom_range(2) == 0 && u_formal.count[2+:2] < 2;
      for (int source = 0; source < 2; source++) begin
        push_lane[source*3+:3] = 3'($urandom_range(7));
        push_words[source*2+:2] = 2'($urandom_range(1, 3));
        push_carry[source] = (push_lane[source*3+:3] == 3'd7 && push_words[source*2+1]) ||
            $urandom_range(1) == 0;
      end
      ev_ready = $urandom_range(3) != 0;
      watch = $urandom_range(7) == 0;
      watch_source = 1'($urandom_range(1));
      if (u_formal.ev_valid && ev_ready) begin
        taken++;
        if (u_formal.ev_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] == '0 &&
            u_formal.ev_addr[`SMN_SPAD_GROUP_MSB:`SMN_SPAD_GROUP_LSB] == 3'd1)
          wrapped++;
      end
    end
    if (taken < 1000) $error("only %0d events were taken", taken);
    if (wrapped < 20) $error("only %0d events were carried into group 1", wrapped);
    $display("PASS tb_spad_events");
    $finish;
  end

endmodule
