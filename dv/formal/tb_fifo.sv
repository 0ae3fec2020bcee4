module tb_fifo;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       flush = 1'b0;
  logic       in_valid = 1'b0;
  logic [3:0] in_data = '0;
  logic       out_ready = 1'b0;
  logic       watch = 1'b0;
  int         pops = 0;

  smn_fifo_formal u_formal (.*);

  always #5 clk = !clk;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20000) begin
      @(negedge clk);
      flush = ($urandom_range(99) == 0);
      in_valid = $urandom_range(1);
      in_data = 4'($urandom);
      out_ready = ($urandom_range(3) != 0);
      watch = ($urandom_range(7) == 0);
      if (u_formal.out_valid && out_ready) pops++;
    end
    if (pops < 1000) $error("only %0d entries left the queue", pops);
    $display("PASS tb_fifo");
    $finish;
  end

endmodule
