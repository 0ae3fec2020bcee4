module tb_spad_grant;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        sweep_end = 1'b0;
  logic [ 2:0] port_valid = '0;
  logic [ 2:0] port_room = '1;
  logic [ 2:0] port_param = '0;
  logic [ 2:0] port_carry = '0;
  logic [ 8:0] port_group = '0;
  logic [ 8:0] port_start = '0;
  logic [23:0] port_lanes = '0;
  logic [23:0] port_merge = '0;
  logic        scrub_req = 1'b0;
  logic        scrub_fix = 1'b0;
  int          grants = 0;
  int          carries = 0;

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
      carries += $countones(u_formal.port_grant & port_carry);
      @(negedge clk);
      sweep_end = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if (!held[port]) begin
          logic [7:0] lanes;
          logic [2:0] start;
          start = 3'($urandom);
          lanes = ($urandom_range(1) ? 8'h0f : 8'hff) << start |
              ($urandom_range(1) ? 8'h0f : 8'hff) >> (8 - start);
          port_valid[port] = $urandom_range(3) != 0;
          port_param[port] = $urandom_range(7) == 0;
          port_group[port*3+:3] = 3'($urandom_range(1));
          port_start[port*3+:3] = start;
          port_lanes[port*8+:8] = lanes;
          port_merge[port*8+:8] = $urandom_range(1) ? lanes & 8'($urandom) : '0;
          // windows of group 0 that wrap may carry into group 1
          port_carry[port] = !port_param[port] && port_group[port*3+:3] == 3'd0 &&
              (lanes & ~(8'hff << start)) != '0 && $urandom_range(1);
        end
      end
      port_room = '1;
      scrub_req = $urandom_range(3) == 0;
      scrub_fix = $urandom_range(1);
    end
    if (grants < 10000) $error("only %0d grants", grants);
    if (carries < 1000) $error("only %0d carried grants", carries);
    $display("PASS tb_spad_grant");
    $finish;
  end

endmodule
