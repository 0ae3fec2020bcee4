module tb_spad_arb;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 3:0] req = '0;
  logic [15:0] req_lanes = '0;
  logic [ 3:0] busy = '0;
  int          grants = 0;
  int          waits = 0;

  smn_spad_arb_formal u_formal (.*);

  always #5 clk = !clk;

  // a requester keeps its lanes until it is granted, and sometimes leaves
  // early, as a scratchpad port without room does
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20000) begin
      @(posedge clk);
      grants += $countones(u_formal.grant);
      waits += $countones(req & ~u_formal.grant);
      @(negedge clk);
      for (int index = 0; index < 4; index++) begin
        if (!req[index] || u_formal.grant[index]) begin
          req[index] = $urandom_range(2) != 0;
          req_lanes[index*4+:4] = 4'($urandom_range(1, 15));
        end else if ($urandom_range(15) == 0) begin
          req[index] = 1'b0;
        end
      end
      busy = ($urandom_range(2) == 0) ? 4'($urandom) : '0;
    end
    if (grants < 5000) $error("only %0d grants", grants);
    if (waits < 5000) $error("only %0d waiting cycles", waits);
    $display("PASS tb_spad_arb");
    $finish;
  end

endmodule
