module smn_spad_grant_formal #(
    parameter ROOM_KEPT = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sweep_end,
    input logic [ 2:0] port_valid,
    input logic [ 2:0] port_room,
    input logic [ 2:0] port_param,
    input logic [ 2:0] port_carry,
    input logic [ 8:0] port_group,
    input logic [ 8:0] port_start,
    input logic [23:0] port_lanes,
    input logic [23:0] port_merge,
    input logic        scrub_req,
    input logic        scrub_fix
);

  localparam NUM_PORTS = 3;
  localparam GROUPS = 2;
  localparam LANES = 8;
  localparam BANKS = GROUPS * LANES;

  // the scratchpad's stated bound, and the wait that the age order gives
  // three ports that may all merge
  localparam WAIT_BOUND = 32;
  localparam WAIT_DERIVED = 5 + 4 * (NUM_PORTS - 1);

  logic                        open_reg;
  logic                        open_now;
  logic                        open_next;
  logic [           BANKS-1:0] bank_busy_next;
  logic                        param_busy_next;
  logic [       NUM_PORTS-1:0] port_grant;
  logic [NUM_PORTS*GROUPS-1:0] group_grant;
  logic [       NUM_PORTS-1:0] param_grant;
  logic                        scrub_grant;
  logic [       NUM_PORTS-1:0] port_eligible;
  logic [ NUM_PORTS*LANES-1:0] port_slots;
  logic [ NUM_PORTS*LANES-1:0] port_partial;

  // the lanes and merged lanes in the request's slot order, turned back by
  // the start lane as the scratchpad decodes them
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_slots[port*LANES+:LANES] = LANES'({2{port_lanes[port*LANES+:LANES]}} >>
                                              port_start[port*3+:3]);
      port_partial[port*LANES+:LANES] = LANES'({2{port_merge[port*LANES+:LANES]}} >>
                                                port_start[port*3+:3]);
    end
  end

  smn_spad_grant #(
      .NUM_PORTS(NUM_PORTS),
      .GROUPS   (GROUPS),
      .LANES    (LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_now       (open_now),
      .open_next      (open_next),
      .port_valid     (port_valid),
      .port_room      (port_room),
      .port_param     (port_param),
      .port_carry     (port_carry),
      .port_group     (port_group),
      .port_start     (port_start),
      .port_lanes     (port_lanes),
      .port_merge     (port_merge),
      .port_slots     (port_slots),
      .port_partial   (port_partial),
      .bank_busy_next (bank_busy_next),
      .param_busy_next(param_busy_next),
      .scrub_req      (scrub_req),
      .scrub_fix      (scrub_fix),
      .port_grant     (port_grant),
      .group_grant    (group_grant),
      .param_grant    (param_grant),
      .scrub_grant    (scrub_grant),
      .port_eligible  (port_eligible)
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // ports open the cycle after the initialization sweep ends
  always_ff @(posedge clk) open_reg <= rst_n && (open_reg || sweep_end);
  assign open_now  = rst_n && open_reg;
  assign open_next = open_reg || sweep_end;

  // lanes of each port below its start lane that a carried request takes
  // from the next group
  logic [NUM_PORTS*LANES-1:0] carried;
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      carried[port*LANES+:LANES] = port_carry[port] ?
          port_lanes[port*LANES+:LANES] & ~({LANES{1'b1}} << port_start[port*3+:3]) : '0;
    end
  end

  // lanes and merged lanes of each port in each group
  logic [LANES-1:0] lanes_of [NUM_PORTS][GROUPS];
  logic [LANES-1:0] merges_of[NUM_PORTS][GROUPS];
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [LANES-1:0] part;
        part = '0;
        if (!port_param[port] && int'(port_group[port*3+:3]) == group)
          part = ~carried[port*LANES+:LANES];
        else if (!port_param[port] && port_carry[port] && int'(port_group[port*3+:3]) + 1 == group)
          part = carried[port*LANES+:LANES];
        lanes_of[port][group]  = port_lanes[port*LANES+:LANES] & part;
        merges_of[port][group] = port_merge[port*LANES+:LANES] & part;
      end
    end
  end

  // A request uses its banks in the cycle after its grant, and a
  // read-modify-write holds them for three more cycles. The bank
  // controller reports those granted two and three cycles ago.
  logic [BANKS-1:0] merge1_reg;
  logic [BANKS-1:0] merge2_reg;
  logic [BANKS-1:0] merge3_reg;
  logic             param_merge1_reg;
  logic             param_merge2_reg;
  logic             param_merge3_reg;
  logic [BANKS-1:0] merge_now;
  logic             param_merge_now;

  always_comb begin
    merge_now = '0;
    param_merge_now = scrub_grant && scrub_fix;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (port_grant[port]) begin
          merge_now[group*LANES+:LANES] = merge_now[group*LANES+:LANES] | merges_of[port][group];
        end
      end
      if (param_grant[port] && port_merge[port*LANES]) param_merge_now = 1'b1;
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
      merge1_reg       <= merge_now;
      merge2_reg       <= merge1_reg;
      merge3_reg       <= merge2_reg;
      param_merge1_reg <= param_merge_now;
      param_merge2_reg <= param_merge1_reg;
      param_merge3_reg <= param_merge2_reg;
    end
  end

  assign bank_busy_next  = merge2_reg | merge3_reg;
  assign param_busy_next = param_merge2_reg || param_merge3_reg;

  // a waiting request is held unchanged until it is accepted, since a
  // requester withdraws one only when the engine aborts; without ROOM_KEPT
  // the room of every port may change in any cycle
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic held_reg;
      logic [23:0] held_request_reg;
      logic [5:0] wait_reg;
      wire [23:0] request = {
        port_param[port],
        port_carry[port],
        port_group[port*3+:3],
        port_start[port*3+:3],
        port_lanes[port*LANES+:LANES],
        port_merge[port*LANES+:LANES]
      };

      always_ff @(posedge clk) begin
        held_reg <= rst_n && port_valid[port] && !port_grant[port];
        held_request_reg <= request;
        if (!rst_n || !port_eligible[port] || port_grant[port]) wait_reg <= '0;
        else if (wait_reg != 6'd63) wait_reg <= wait_reg + 1'b1;
      end

      always_ff @(posedge clk) begin
        if (held_reg) assume (port_valid[port] && request == held_request_reg);
        if (ROOM_KEPT) assume (port_room[port]);
        if (port_valid[port]) begin
          assume (port_lanes[port*LANES+:LANES] != '0);
          assume ((port_merge[port*LANES+:LANES] & ~port_lanes[port*LANES+:LANES]) == '0);
          assume (port_group[port*3+:3] < GROUPS);
        end
        // a window wraps into the next group, never past the last one
        if (port_carry[port]) begin
          assume (!port_param[port] && port_group[port*3+:3] < GROUPS - 1);
          assume (carried[port*LANES+:LANES] != '0);
        end
      end

      always_ff @(posedge clk) begin
        if (!init_reg) begin
          a_accepted_in_time : assert (wait_reg < WAIT_BOUND);
          a_accepted_in_derived_time : assert (wait_reg <= WAIT_DERIVED);
        end
      end
    end
  endgenerate

  // every bank and the parameter store have one owner in a cycle
  wire [NUM_PORTS:0] param_owners = {param_grant, scrub_grant};

  logic [BANKS-1:0] seen;
  logic [BANKS-1:0] overlap;
  logic [NUM_PORTS*GROUPS-1:0] expected_groups;

  always_comb begin
    seen = '0;
    overlap = '0;
    expected_groups = '0;
    for (int index = 0; index < NUM_PORTS; index++) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (port_grant[index] && !port_param[index] && (int'(port_group[index*3+:3]) == group ||
            (port_carry[index] && int'(port_group[index*3+:3]) + 1 == group)))
          expected_groups[index*GROUPS+group] = 1'b1;
        if (group_grant[index*GROUPS+group]) begin
          overlap[group*LANES+:LANES] = overlap[group*LANES+:LANES] |
              (seen[group*LANES+:LANES] & lanes_of[index][group]);
          seen[group*LANES+:LANES] = seen[group*LANES+:LANES] | lanes_of[index][group];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_one_owner : assert (overlap == '0);
      a_groups : assert (group_grant == expected_groups);
      a_not_held : assert ((seen & (merge1_reg | merge2_reg | merge3_reg)) == '0);
      a_param_one_owner : assert ((param_owners & (param_owners - 1'b1)) == '0);
      a_param_not_held :
      assert (!(|param_grant || scrub_grant) ||
          !(param_merge1_reg || param_merge2_reg || param_merge3_reg));
    end
  end

endmodule
