module tb_spad_grant;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        sweep_end = 1'b0;
  logic [ 2:0] req_valid = '0;
  logic [ 2:0] req_param = '0;
  logic [47:0] req_banks = '0;
  logic [47:0] req_merge = '0;
  logic [ 2:0] port_room = '1;
  logic        scrub_req = 1'b0;
  logic        scrub_fix = 1'b0;
  int          grants = 0;
  int          spanning = 0;
  int          full = 0;

  smn_spad_grant_formal u_formal (.*);

  wire [2:0] held = {
    u_formal.g_port[2].held_reg, u_formal.g_port[1].held_reg, u_formal.g_port[0].held_reg
  };

  always #5 clk = !clk;

  // a port keeps its request until it is accepted, and room stays with a
  // port while it waits
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    sweep_end = 1'b1;
    repeat (20000) begin
      @(posedge clk);
      grants += $countones(u_formal.port_grant);
      for (int port = 0; port < 3; port++) begin
        if (u_formal.port_grant[port] && u_formal.head_banks[port*16+:8] != '0 &&
            u_formal.head_banks[port*16+8+:8] != '0)
          spanning++;
        if (u_formal.count[port*2+:2] == 2'd2) full++;
      end
      @(negedge clk);
      sweep_end = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if (!held[port]) begin
          logic [ 7:0] lanes;
          logic [ 2:0] start;
          logic [15:0] banks;
          start = 3'($urandom);
          lanes = $urandom_range(1) ? 8'h0f : 8'hff;
          // a window from the start lane, which may run into group 1
          banks = 16'(lanes) << start;
          if ($urandom_range(1)) banks = banks & 16'h00ff | 16'(banks[15:8]);
          if ($urandom_range(4) == 0) banks = banks & 16'($urandom);
          req_valid[port] = $urandom_range(3) != 0;
          req_param[port] = $urandom_range(7) == 0;
          req_banks[port*16+:16] = req_param[port] ? '0 : banks;
          req_merge[port*16+:16] = req_param[port] ? 16'($urandom_range(1)) :
              $urandom_range(1) ? banks & 16'($urandom) : '0;
        end
      end
      port_room = '1;
      scrub_req = $urandom_range(3) == 0;
      scrub_fix = $urandom_range(1);
    end
    if (grants < 10000) $error("only %0d grants", grants);
    if (spanning < 1000) $error("only %0d grants on both groups", spanning);
    if (full < 1000) $error("a buffer was full in only %0d cycles", full);
    $display("PASS tb_spad_grant");
    $finish;
  end

endmodule
