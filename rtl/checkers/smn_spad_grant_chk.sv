module smn_spad_grant_chk #(
    parameter NUM_PORTS = 9,
    parameter GROUPS    = 8,
    parameter LANES     = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [       NUM_PORTS-1:0] port_carry,
    input logic [     NUM_PORTS*3-1:0] port_group,
    input logic [     NUM_PORTS*3-1:0] port_start,
    input logic [ NUM_PORTS*LANES-1:0] port_lanes,
    input logic [ NUM_PORTS*LANES-1:0] port_merge,
    input logic [NUM_PORTS*GROUPS-1:0] group_grant,
    input logic [       NUM_PORTS-1:0] param_grant,
    input logic [       NUM_PORTS-1:0] port_eligible,
    input logic [       NUM_PORTS-1:0] port_grant,
    input logic                        scrub_grant,
    input logic                        scrub_fix
);

  localparam BANKS = GROUPS * LANES;

  // banks that a read-modify-write granted in the last three cycles still holds
  logic [BANKS-1:0] granted;
  logic [BANKS-1:0] merged;
  logic             param_merged;
  logic [BANKS-1:0] merge1_reg;
  logic [BANKS-1:0] merge2_reg;
  logic [BANKS-1:0] merge3_reg;
  logic             param_merge1_reg;
  logic             param_merge2_reg;
  logic             param_merge3_reg;

  logic [BANKS-1:0] overlap;

  always_comb begin
    overlap = '0;
    granted = '0;
    merged = '0;
    param_merged = scrub_grant && scrub_fix;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [LANES-1:0] carried;
      carried = port_carry[port] ? port_lanes[port*LANES+:LANES] &
          ~({LANES{1'b1}} << port_start[port*3+:3]) : '0;
      for (int group = 0; group < GROUPS; group++) begin
        logic [LANES-1:0] lanes;
        lanes = (int'(port_group[port*3+:3]) == group) ? port_lanes[port*LANES+:LANES] & ~carried :
            carried;
        if (group_grant[port*GROUPS+group]) begin
          overlap[group*LANES+:LANES] |= granted[group*LANES+:LANES] & lanes;
          granted[group*LANES+:LANES] |= lanes;
          merged[group*LANES+:LANES] |= port_merge[port*LANES+:LANES] & lanes;
        end
      end
      if (param_grant[port] && port_merge[port*LANES]) param_merged = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge1_reg       <= '0;
      merge2_reg       <= '0;
      merge3_reg       <= '0;
      param_merge1_reg <= 1'b0;
      param_merge2_reg <= 1'b0;
      param_merge3_reg <= 1'b0;
    end else begin
      merge1_reg       <= merged;
      merge2_reg       <= merge1_reg;
      merge3_reg       <= merge2_reg;
      param_merge1_reg <= param_merged;
      param_merge2_reg <= param_merge1_reg;
      param_merge3_reg <= param_merge2_reg;
    end
  end

  a_grant_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0 && $onehot0(
      {param_grant, scrub_grant}
  ));

  // a port is granted its home group, and the next group when it carries
  logic [NUM_PORTS*GROUPS-1:0] expected_groups;
  always_comb begin
    expected_groups = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_grant[port] && !param_grant[port]) begin
        for (int group = 0; group < GROUPS; group++) begin
          if (int'(port_group[port*3+:3]) == group ||
              (port_carry[port] && int'(port_group[port*3+:3]) + 1 == group))
            expected_groups[port*GROUPS+group] = 1'b1;
        end
      end
    end
  end

  a_grant_groups :
  assert property (@(posedge clk) disable iff (!rst_n) group_grant == expected_groups);

  a_grant_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) (granted & (merge1_reg | merge2_reg | merge3_reg)) == '0);

  a_grant_param_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|param_grant || scrub_grant) |-> !(param_merge1_reg || param_merge2_reg || param_merge3_reg));

  // an eligible request is accepted within the scratchpad's bound
  localparam WAIT_BOUND = 32;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic [5:0] wait_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || !port_eligible[port] || port_grant[port]) wait_reg <= '0;
        else if (wait_reg != '1) wait_reg <= wait_reg + 1'b1;
      end

      a_grant_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) wait_reg < WAIT_BOUND);
    end
  endgenerate

endmodule

bind smn_spad_grant smn_spad_grant_chk #(
    .NUM_PORTS(NUM_PORTS),
    .GROUPS   (GROUPS),
    .LANES    (LANES)
) u_grant_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_carry   (port_carry),
    .port_group   (port_group),
    .port_start   (port_start),
    .port_lanes   (port_lanes),
    .port_merge   (port_merge),
    .group_grant  (group_grant),
    .param_grant  (param_grant),
    .port_eligible(port_eligible),
    .port_grant   (port_grant),
    .scrub_grant  (scrub_grant),
    .scrub_fix    (scrub_fix)
);
