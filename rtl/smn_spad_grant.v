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
    input  wire [       NUM_PORTS-1:0] port_carry,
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

  localparam BANKS = GROUPS * LANES;

  // reservations made in the previous cycle
  reg  [      NUM_PORTS-1:0] resv_valid_reg;
  reg  [      NUM_PORTS-1:0] resv_param_reg;
  reg  [    NUM_PORTS*3-1:0] resv_group_reg;
  reg  [NUM_PORTS*LANES-1:0] resv_lanes_reg;
  reg  [      NUM_PORTS-1:0] resv_carry_reg;
  reg  [    NUM_PORTS*3-1:0] resv_start_reg;
  reg  [    NUM_PORTS*3-1:0] last_start_reg;
  reg  [    NUM_PORTS*3-1:0] last_group_reg;
  reg  [      NUM_PORTS-1:0] last_param_reg;
  reg  [NUM_PORTS*LANES-1:0] last_lanes_reg;
  reg  [    NUM_PORTS*3-1:0] before_start_reg;

  wire [      NUM_PORTS-1:0] held;
  wire [      NUM_PORTS-1:0] follow;
  wire [NUM_PORTS*LANES-1:0] follow_lanes;
  wire [    NUM_PORTS*3-1:0] follow_group;
  wire [      NUM_PORTS-1:0] follow_param;
  wire [NUM_PORTS*BANKS-1:0] port_banks;
  wire [NUM_PORTS*BANKS-1:0] follow_banks;
  wire [NUM_PORTS*BANKS-1:0] resv_merge;
  wire [   GROUPS*LANES-1:0] merge_busy;
  wire [      NUM_PORTS-1:0] exact_win;
  wire [      NUM_PORTS-1:0] follow_win;
  wire [      NUM_PORTS-1:0] param_exact_win;
  wire [      NUM_PORTS-1:0] param_follow_win;
  wire [      NUM_PORTS-1:0] param_held;
  wire                       param_merge_next;
  wire                       param_next;
  reg                        param_busy_reg;

  // a request is accepted when it fits the banks reserved for its port, so
  // ready needs only the lane decode of the request and a compare
  genvar port;
  genvar group;
  genvar other;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fit
      wire [LANES-1:0] lanes;
      wire [LANES-1:0] carried;
      wire [LANES-1:0] resv_carried;
      wire             fit;

      assign lanes = port_lanes[port*LANES+:LANES];
      assign carried = port_carry[port] ?
          lanes & ~({LANES{1'b1}} << port_start[port*3+:3]) : {LANES{1'b0}};
      assign resv_carried = resv_carry_reg[port] ?
          ~({LANES{1'b1}} << resv_start_reg[port*3+:3]) : {LANES{1'b0}};

      // a carried request fits only a reservation made for it, which
      // split its lanes between the two groups at the same start lane
      assign fit = resv_valid_reg[port] && (port_param[port] ? resv_param_reg[port] :
          (!resv_param_reg[port] && (port_group[port*3+:3] == resv_group_reg[port*3+:3]) &&
          (port_carry[port] == resv_carry_reg[port]) &&
          (!port_carry[port] || (port_start[port*3+:3] == resv_start_reg[port*3+:3])) &&
          ((lanes & ~resv_lanes_reg[port*LANES+:LANES]) == {LANES{1'b0}})));

      assign port_grant[port] = port_valid[port] && open_now && fit;
      assign param_grant[port] = port_grant[port] && port_param[port];

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire home;
        wire next;
        wire resv_home;
        wire resv_next;

        assign home = !port_param[port] && (port_group[port*3+:3] == group);
        assign next = port_carry[port] && (port_group[port*3+:3] + 3'd1 == group);
        assign group_grant[port*GROUPS+group] = port_grant[port] && (home || next);
        assign port_banks[port*BANKS+group*LANES+:LANES] = ({LANES{home}} & lanes & ~carried) |
            ({LANES{next}} & carried);

        // Merged lanes are placed by the reservation, not by the request,
        // and counted whenever a reserved port asks. A request granted now
        // lies inside its reservation, so the fit test stays out of the next
        // cycle's reservations.
        assign resv_home = !resv_param_reg[port] && (resv_group_reg[port*3+:3] == group);
        assign resv_next = resv_carry_reg[port] && (resv_group_reg[port*3+:3] + 3'd1 == group);
        assign resv_merge[port*BANKS+group*LANES+:LANES] =
            {LANES{port_valid[port] && resv_valid_reg[port]}} &
            port_merge[port*LANES+:LANES] & resv_lanes_reg[port*LANES+:LANES] &
            (({LANES{resv_home}} & ~resv_carried) | ({LANES{resv_next}} & resv_carried));
      end
    end
  endgenerate

  // the scrubber takes only cycles no port asks for or has reserved
  assign scrub_grant = scrub_req && !param_busy_reg &&
      ((port_valid & port_param) == {NUM_PORTS{1'b0}}) &&
      ((resv_valid_reg & resv_param_reg) == {NUM_PORTS{1'b0}});

  // banks that a read-modify-write granted now keeps busy next cycle
  integer source;
  reg [BANKS-1:0] merge_sum;
  reg param_merge_sum;
  always @(*) begin
    merge_sum = {BANKS{1'b0}};
    param_merge_sum = scrub_grant && scrub_fix;
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      merge_sum = merge_sum | resv_merge[source*BANKS+:BANKS];
      if (port_valid[source] && resv_valid_reg[source] && resv_param_reg[source] &&
          port_merge[source*LANES]) begin
        param_merge_sum = 1'b1;
      end
    end
  end

  assign merge_busy = bank_busy_next | merge_sum;
  assign param_merge_next = param_merge_sum;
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

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign follow_banks[port*BANKS+group*LANES+:LANES] =
            {LANES{!follow_param[port] && (follow_group[port*3+:3] == group)}} &
            follow_lanes[port*LANES+:LANES];
      end
    end
  endgenerate

  assign port_eligible = port_valid & port_room & {NUM_PORTS{open_now}};
  assign held = port_valid & ~port_grant & port_room & {NUM_PORTS{open_next}};
  assign follow = port_valid & port_grant & port_room & {NUM_PORTS{open_next}};
  assign param_held = held & port_param;

  // waiting requests first, oldest first, on every bank of the request, so
  // a window that wraps into the next group takes both groups at once
  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (BANKS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (held & ~port_param),
      .req_lanes(port_banks),
      .busy     (merge_busy),
      .grant    (exact_win)
  );

  // then follow-on requests, on banks that stay free next cycle and that
  // no waiting request and no follow-on request of a lower port wants,
  // each clash tested on its own so that the grants of this cycle enter
  // only the last gates
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_follow_win
      wire [    BANKS-1:0] wanted;
      wire [NUM_PORTS-1:0] held_clash;
      wire [NUM_PORTS-1:0] ahead_clash;

      assign wanted = follow_banks[port*BANKS+:BANKS];

      for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_other
        assign held_clash[other] = held[other] && (|(wanted & port_banks[other*BANKS+:BANKS]));
        if (other < port) begin : g_ahead
          assign ahead_clash[other] = follow[other] &&
              (|(wanted & follow_banks[other*BANKS+:BANKS]));
        end else begin : g_behind
          assign ahead_clash[other] = 1'b0;
        end
      end

      assign follow_win[port] = follow[port] && !follow_param[port] &&
          ((wanted & merge_busy) == {BANKS{1'b0}}) &&
          (held_clash == {NUM_PORTS{1'b0}}) && (ahead_clash == {NUM_PORTS{1'b0}});
    end
  endgenerate

  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (1)
  ) u_param_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (param_held),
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
        resv_valid_reg[slot] <= exact_win[slot] || follow_win[slot] || param_exact_win[slot] ||
            param_follow_win[slot];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NUM_PORTS; slot = slot + 1) begin
      resv_param_reg[slot] <= held[slot] ? port_param[slot] : follow_param[slot];
      resv_group_reg[slot*3+:3] <= held[slot] ? port_group[slot*3+:3] : follow_group[slot*3+:3];
      resv_lanes_reg[slot*LANES+:LANES] <= held[slot] ? port_lanes[slot*LANES+:LANES] :
          follow_lanes[slot*LANES+:LANES];
      resv_carry_reg[slot] <= held[slot] && port_carry[slot];
      resv_start_reg[slot*3+:3] <= port_start[slot*3+:3];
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
