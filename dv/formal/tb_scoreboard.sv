module tb_scoreboard;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       clear = 1'b0;
  logic       enter = 1'b0;
  logic [2:0] enter_port = '0;
  logic [4:0] cand_en = '0;
  logic [2:0] cand_rd0_lo = '0;
  logic [2:0] cand_rd0_hi = '0;
  logic [2:0] cand_rd1_lo = '0;
  logic [2:0] cand_rd1_hi = '0;
  logic [2:0] cand_wr_lo = '0;
  logic [2:0] cand_wr_hi = '0;
  logic [2:0] cand_mem_lo = '0;
  logic [2:0] cand_mem_hi = '0;
  logic [5:0] start = '0;
  logic [4:0] done = '0;
  logic       st_read_done = 1'b0;
  int         started = 0;

  smn_scoreboard_formal u_formal (.*);

  always #5 clk = !clk;

  // steps start only when the window lets them, and units complete the
  // steps they took in order, a store after its read
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (40000) begin
      @(negedge clk);
      clear = $urandom_range(2047) == 0;
      enter = u_formal.room && $urandom_range(1);
      enter_port = 3'($urandom_range(5));
      cand_en = 5'($urandom);
      {cand_rd0_lo, cand_rd0_hi, cand_rd1_lo, cand_rd1_hi} = 12'($urandom);
      {cand_wr_lo, cand_wr_hi, cand_mem_lo, cand_mem_hi} = 12'($urandom);
      for (int port = 0; port < 6; port++) begin
        start[port] = u_formal.head_go[port] && $urandom_range(1);
        if (start[port]) started++;
      end
      for (int port = 0; port < 5; port++) begin
        done[port] = u_formal.completed_reg[port] != u_formal.started_reg[port] &&
            $urandom_range(3) == 0;
      end
      done[1] = done[1] && u_formal.completed_reg[1] != u_formal.read_reg;
      st_read_done = u_formal.read_reg != u_formal.started_reg[1] && $urandom_range(1);
    end
    if (started < 5000) $error("only %0d steps started", started);
    $display("PASS tb_scoreboard");
    $finish;
  end

endmodule
