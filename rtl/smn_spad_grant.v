module smn_spad_grant #(
    parameter NUM_PORTS = 9,
    parameter GROUPS    = 8,
    parameter LANES     = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        open_now,
    input  wire                        open_next,
    input  wire [       NUM_PORTS-1:0] port_valid,
    input  wire [       NUM_PORTS-1:0] port_room,
    input  wire [       NUM_PORTS-1:0] port_param,
    input  wire [     NUM_PORTS*3-1:0] port_group,
    input  wire [     NUM_PORTS*3-1:0] port_start,
    input  wire [ NUM_PORTS*LANES-1:0] port_lanes,
    input  wire [ NUM_PORTS*LANES-1:0] port_merge,
    input  wire [    GROUPS*LANES-1:0] bank_busy_next,
    input  wire                        param_busy_next,
    input  wire                        scrub_req,
    input  wire                        scrub_fix,
    output wire [       NUM_PORTS-1:0] port_grant,
    output wire [NUM_PORTS*GROUPS-1:0] group_grant,
    output wire [       NUM_PORTS-1:0] param_grant,
    output wire                        scrub_grant,
    output wire [       NUM_PORTS-1:0] port_eligible
);

  // reservations made in the previous cycle
  reg  [       NUM_PORTS-1:0] resv_valid_reg;
  reg  [       NUM_PORTS-1:0] resv_param_reg;
  reg  [     NUM_PORTS*3-1:0] resv_group_reg;
  reg  [ NUM_PORTS*LANES-1:0] resv_lanes_reg;
  reg  [     NUM_PORTS*3-1:0] last_start_reg;
  reg  [     NUM_PORTS*3-1:0] last_group_reg;
  reg  [       NUM_PORTS-1:0] last_param_reg;
  reg  [ NUM_PORTS*LANES-1:0] last_lanes_reg;
  reg  [     NUM_PORTS*3-1:0] before_start_reg;

  wire [       NUM_PORTS-1:0] held;
  wire [       NUM_PORTS-1:0] present;
  wire [       NUM_PORTS-1:0] follow;
  wire [ NUM_PORTS*LANES-1:0] follow_lanes;
  wire [     NUM_PORTS*3-1:0] follow_group;
  wire [       NUM_PORTS-1:0] follow_param;
  wire [    GROUPS*LANES-1:0] merge_next;
  wire [    GROUPS*LANES-1:0] busy_next;
  wire                        param_merge_next;
  wire                        param_next;
  wire [NUM_PORTS*GROUPS-1:0] exact_win;
  wire [NUM_PORTS*GROUPS-1:0] follow_win;
  wire [       NUM_PORTS-1:0] param_exact_win;
  wire [       NUM_PORTS-1:0] param_follow_win;
  wire [       NUM_PORTS-1:0] param_held;
  reg                         param_busy_reg;

  // a request is accepted when it fits the banks reserved for its port, so
  // ready needs only the lane decode of the request and a compare
  genvar port;
  genvar group;
  genvar other;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fit
      wire [LANES-1:0] lanes;
      wire             fit;

      assign lanes = port_lanes[port*LANES+:LANES];
      assign fit = resv_valid_reg[port] && (port_param[port] ? resv_param_reg[port] :
          (!resv_param_reg[port] && (port_group[port*3+:3] == resv_group_reg[port*3+:3]) &&
          ((lanes & ~resv_lanes_reg[port*LANES+:LANES]) == {LANES{1'b0}})));

      assign port_grant[port] = port_valid[port] && open_now && fit;
      assign param_grant[port] = port_grant[port] && port_param[port];

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign group_grant[port*GROUPS+group] = port_grant[port] && !port_param[port] &&
            (port_group[port*3+:3] == group);
      end
    end
  endgenerate

  // the scrubber takes only cycles no port asks for or has reserved
  assign scrub_grant = scrub_req && !param_busy_reg &&
      ((port_valid & port_param) == {NUM_PORTS{1'b0}}) &&
      ((resv_valid_reg & resv_param_reg) == {NUM_PORTS{1'b0}});

  // banks that a read-modify-write granted now keeps busy next cycle
  integer source;
  integer bank;
  reg [GROUPS*LANES-1:0] merge_sum;
  reg param_merge_sum;
  always @(*) begin
    merge_sum = {GROUPS * LANES{1'b0}};
    param_merge_sum = scrub_grant && scrub_fix;
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      for (bank = 0; bank < GROUPS; bank = bank + 1) begin
        if (group_grant[source*GROUPS+bank]) begin
          merge_sum[bank*LANES+:LANES] = merge_sum[bank*LANES+:LANES] |
              port_merge[source*LANES+:LANES];
        end
      end
      if (param_grant[source] && port_merge[source*LANES]) begin
        param_merge_sum = 1'b1;
      end
    end
  end

  assign merge_next = merge_sum;
  assign param_merge_next = param_merge_sum;
  assign busy_next = bank_busy_next | merge_next;
  assign param_next = param_busy_next || param_merge_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      param_busy_reg <= 1'b0;
    end else begin
      param_busy_reg <= param_next;
    end
  end

  // reservations for the next cycle; a waiting request asks for its own
  // lanes, and a port served now asks for its next request, guessed from
  // the lanes its last requests moved by
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_follow
      wire             alternate;
      wire [      2:0] start;
      wire [      2:0] reference;
      wire [LANES-1:0] turned;
      wire [LANES-1:0] lanes;

      // a port that went to another group or store than its last request
      // is taken to alternate between two streams of the same stride, such
      // as the DMA's weight and load writes, so its next request is the
      // last one moved by that stride
      assign alternate = (port_param[port] != last_param_reg[port]) ||
          (!port_param[port] && (port_group[port*3+:3] != last_group_reg[port*3+:3]));
      // the lanes are turned left by the start lane and back by the reference
      // lane, which avoids a subtract between the address and the rotation
      assign start = port_start[port*3+:3];
      assign reference = alternate ? before_start_reg[port*3+:3] : last_start_reg[port*3+:3];
      assign lanes = alternate ? last_lanes_reg[port*LANES+:LANES] : port_lanes[port*LANES+:LANES];
      assign turned = (lanes << start) | (lanes >> (4'd8 - {1'b0, start}));
      assign follow_lanes[port*LANES+:LANES] = (turned >> reference) |
          (turned << (4'd8 - {1'b0, reference}));
      assign follow_group[port*3+:3] = alternate ? last_group_reg[port*3+:3] : port_group[port*3+:3];
      assign follow_param[port] = alternate ? last_param_reg[port] : port_param[port];
    end
  endgenerate

  assign port_eligible = port_valid & port_room & {NUM_PORTS{open_now}};
  assign held = port_valid & ~port_grant & port_room & {NUM_PORTS{open_next}};
  assign follow = port_valid & port_grant & port_room & {NUM_PORTS{open_next}};
  assign param_held = held & port_param;

  // a port without room must not hold the round-robin pointer, or a port
  // behind it can wait on banks that others keep busy for as long as its
  // room keeps changing
  assign present = port_valid & port_room & {NUM_PORTS{open_next}};

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_arb
      wire [NUM_PORTS-1:0] held_here;
      wire [NUM_PORTS-1:0] absent_here;
      wire [NUM_PORTS-1:0] follow_here;
      wire [NUM_PORTS-1:0] exact_grant;

      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_req
        assign held_here[port] = held[port] && !port_param[port] &&
            (port_group[port*3+:3] == group);
        assign absent_here[port] = !(present[port] && !port_param[port] &&
            (port_group[port*3+:3] == group));
        assign follow_here[port] = follow[port] && !follow_param[port] &&
            (follow_group[port*3+:3] == group);
        assign exact_win[port*GROUPS+group] = exact_grant[port];
      end

      // waiting requests first, in round-robin order
      smn_spad_arb #(
          .NUM_REQ(NUM_PORTS),
          .LANES  (LANES)
      ) u_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (held_here),
          .absent   (absent_here),
          .req_lanes(port_lanes),
          .busy     (busy_next[group*LANES+:LANES]),
          .grant    (exact_grant)
      );

      // then follow-on requests, on lanes that stay free next cycle and that
      // no waiting request and no follow-on request of a lower port wants,
      // each clash tested on its own so that the grants of this cycle enter
      // only the last gates
      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_follow_win
        wire [    LANES-1:0] wanted;
        wire [NUM_PORTS-1:0] merge_clash;
        wire [NUM_PORTS-1:0] held_clash;
        wire [NUM_PORTS-1:0] ahead_clash;

        assign wanted = follow_lanes[port*LANES+:LANES];

        for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_other
          assign merge_clash[other] = group_grant[other*GROUPS+group] &&
              (|(wanted & port_merge[other*LANES+:LANES]));
          assign held_clash[other] = held_here[other] && (|(wanted & port_lanes[other*LANES+:LANES]));
          if (other < port) begin : g_ahead
            assign ahead_clash[other] = follow_here[other] &&
                (|(wanted & follow_lanes[other*LANES+:LANES]));
          end else begin : g_behind
            assign ahead_clash[other] = 1'b0;
          end
        end

        assign follow_win[port*GROUPS+group] = follow_here[port] &&
            ((wanted & bank_busy_next[group*LANES+:LANES]) == {LANES{1'b0}}) &&
            (merge_clash == {NUM_PORTS{1'b0}}) && (held_clash == {NUM_PORTS{1'b0}}) &&
            (ahead_clash == {NUM_PORTS{1'b0}});
      end
    end
  endgenerate

  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (1)
  ) u_param_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (param_held),
      .absent   (~(present & port_param)),
      .req_lanes({NUM_PORTS{1'b1}}),
      .busy     (param_next),
      .grant    (param_exact_win)
  );

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_param_follow
      wire [NUM_PORTS-1:0] below;

      assign below = ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << port) - 1'b1;
      assign param_follow_win[port] = follow[port] && follow_param[port] && !param_next &&
          (param_held == {NUM_PORTS{1'b0}}) && ((follow & follow_param & below) == {NUM_PORTS{1'b0}});
    end
  endgenerate

  // reservation registers
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      resv_valid_reg <= {NUM_PORTS{1'b0}};
    end else begin
      for (slot = 0; slot < NUM_PORTS; slot = slot + 1) begin
        resv_valid_reg[slot] <= (|exact_win[slot*GROUPS+:GROUPS]) ||
            (|follow_win[slot*GROUPS+:GROUPS]) || param_exact_win[slot] || param_follow_win[slot];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NUM_PORTS; slot = slot + 1) begin
      resv_param_reg[slot] <= held[slot] ? port_param[slot] : follow_param[slot];
      resv_group_reg[slot*3+:3] <= held[slot] ? port_group[slot*3+:3] : follow_group[slot*3+:3];
      resv_lanes_reg[slot*LANES+:LANES] <= held[slot] ? port_lanes[slot*LANES+:LANES] :
          follow_lanes[slot*LANES+:LANES];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_start_reg   <= {NUM_PORTS * 3{1'b0}};
      last_group_reg   <= {NUM_PORTS * 3{1'b0}};
      last_param_reg   <= {NUM_PORTS{1'b0}};
      last_lanes_reg   <= {NUM_PORTS * LANES{1'b0}};
      before_start_reg <= {NUM_PORTS * 3{1'b0}};
    end else begin
      for (slot = 0; slot < NUM_PORTS; slot = slot + 1) begin
        if (port_grant[slot]) begin
          last_start_reg[slot*3+:3] <= port_start[slot*3+:3];
          last_group_reg[slot*3+:3] <= port_group[slot*3+:3];
          last_param_reg[slot] <= port_param[slot];
          last_lanes_reg[slot*LANES+:LANES] <= port_lanes[slot*LANES+:LANES];
          before_start_reg[slot*3+:3] <= last_start_reg[slot*3+:3];
        end
      end
    end
  end

endmodule
