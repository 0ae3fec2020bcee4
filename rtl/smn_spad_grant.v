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

  // follow-on reservations made in the previous cycle
  reg  [      NUM_PORTS-1:0] resv_valid_reg;
  reg  [      NUM_PORTS-1:0] resv_param_reg;
  reg  [    NUM_PORTS*3-1:0] resv_group_reg;
  reg  [NUM_PORTS*LANES-1:0] resv_lanes_reg;

  // requests that waited in the previous cycle, held unchanged by their ports
  reg  [      NUM_PORTS-1:0] stay_reg;
  reg  [      NUM_PORTS-1:0] stay_param_reg;
  reg  [      NUM_PORTS-1:0] stay_param_merge_reg;
  reg  [NUM_PORTS*LANES-1:0] stay_lanes_reg;
  reg  [NUM_PORTS*BANKS-1:0] stay_banks_reg;
  reg  [NUM_PORTS*BANKS-1:0] stay_merge_reg;

  // the last two requests each port was granted
  reg  [    NUM_PORTS*3-1:0] last_start_reg;
  reg  [    NUM_PORTS*3-1:0] last_group_reg;
  reg  [      NUM_PORTS-1:0] last_param_reg;
  reg  [NUM_PORTS*LANES-1:0] last_lanes_reg;
  reg  [    NUM_PORTS*3-1:0] before_start_reg;

  wire [NUM_PORTS*BANKS-1:0] port_banks;
  wire [NUM_PORTS*BANKS-1:0] merge_banks;
  wire [NUM_PORTS*BANKS-1:0] resv_banks;
  wire [NUM_PORTS*BANKS-1:0] resv_merge;
  wire [NUM_PORTS*BANKS-1:0] wait_banks;
  wire [      NUM_PORTS-1:0] fit;
  wire [      NUM_PORTS-1:0] hold;
  wire [      NUM_PORTS-1:0] param_hold;
  wire [      NUM_PORTS-1:0] exact_win;
  wire [      NUM_PORTS-1:0] param_exact_win;
  wire [      NUM_PORTS-1:0] held;
  wire [      NUM_PORTS-1:0] param_held;
  wire [      NUM_PORTS-1:0] follow;
  wire [NUM_PORTS*LANES-1:0] follow_lanes;
  wire [    NUM_PORTS*3-1:0] follow_group;
  wire [      NUM_PORTS-1:0] follow_param;
  wire [NUM_PORTS*BANKS-1:0] follow_banks;
  wire [      NUM_PORTS-1:0] follow_win;
  wire [      NUM_PORTS-1:0] param_follow_win;
  wire [          BANKS-1:0] reserved;
  wire                       param_reserved;
  wire [          BANKS-1:0] merge_busy;
  reg  [          BANKS-1:0] busy_next_reg;
  reg                        param_busy_next_reg;
  wire                       param_next;
  reg                        param_busy_reg;

  // request decode by group, and the test against a follow-on reservation
  genvar port;
  genvar group;
  genvar other;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fit
      wire [LANES-1:0] lanes;
      wire [LANES-1:0] carried;

      assign lanes = port_lanes[port*LANES+:LANES];
      assign carried = port_carry[port] ?
          lanes & ~({LANES{1'b1}} << port_start[port*3+:3]) : {LANES{1'b0}};

      // a follow-on reservation lies in one group, so a carried request
      // never fits one and waits for its own grant
      assign fit[port] = resv_valid_reg[port] && (port_param[port] ? resv_param_reg[port] :
          (!resv_param_reg[port] && !port_carry[port] &&
          (port_group[port*3+:3] == resv_group_reg[port*3+:3]) &&
          ((lanes & ~resv_lanes_reg[port*LANES+:LANES]) == {LANES{1'b0}})));

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire home;
        wire next;
        wire resv_home;

        assign home = !port_param[port] && (port_group[port*3+:3] == group);
        assign next = port_carry[port] && (port_group[port*3+:3] + 3'd1 == group);
        assign group_grant[port*GROUPS+group] = port_grant[port] && (home || next);
        assign port_banks[port*BANKS+group*LANES+:LANES] = ({LANES{home}} & lanes & ~carried) |
            ({LANES{next}} & carried);
        assign merge_banks[port*BANKS+group*LANES+:LANES] =
            port_merge[port*LANES+:LANES] & port_banks[port*BANKS+group*LANES+:LANES];

        // Merged lanes of a follow-on grant are placed by the reservation
        // rather than by the request, and counted whenever a reserved port
        // asks. A request granted now lies inside its reservation, so this
        // covers it and keeps the fit test out of the next reservations.
        assign resv_home = resv_valid_reg[port] && !resv_param_reg[port] &&
            (resv_group_reg[port*3+:3] == group);
        assign resv_banks[port*BANKS+group*LANES+:LANES] = {LANES{resv_home}} &
            resv_lanes_reg[port*LANES+:LANES];
        assign resv_merge[port*BANKS+group*LANES+:LANES] = {LANES{port_valid[port]}} &
            port_merge[port*LANES+:LANES] & resv_banks[port*BANKS+group*LANES+:LANES];
      end
    end
  endgenerate

  integer source;

  // A request that waited last cycle is granted now from the registered
  // copy of its decode, oldest first, on banks that no read-modify-write
  // holds and no follow-on reservation took, so only a request that arrives
  // now needs the decode and the fit test.
  always @(posedge clk) begin
    if (!rst_n) begin
      stay_reg <= {NUM_PORTS{1'b0}};
    end else begin
      stay_reg <= port_valid & ~port_grant;
    end
  end

  always @(posedge clk) begin
    stay_param_reg <= port_param;
    stay_lanes_reg <= port_lanes;
    stay_banks_reg <= port_banks;
    stay_merge_reg <= merge_banks;
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      stay_param_merge_reg[source] <= port_param[source] && port_merge[source*LANES];
    end
  end

  assign hold = port_valid & stay_reg & port_room & ~stay_param_reg & {NUM_PORTS{open_now}};
  assign param_hold = port_valid & stay_reg & port_room & stay_param_reg & {NUM_PORTS{open_now}};

  reg [BANKS-1:0] reserved_sum;
  reg [BANKS-1:0] merge_sum;
  reg param_merge_sum;
  always @(*) begin
    reserved_sum = {BANKS{1'b0}};
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      reserved_sum = reserved_sum | resv_banks[source*BANKS+:BANKS];
    end
  end

  assign reserved = reserved_sum;
  assign param_reserved = |(resv_valid_reg & resv_param_reg);

  // A read-modify-write holds its banks for the three cycles after its
  // grant, and the banks report only the next two, so the report of the
  // last cycle covers the third.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_next_reg       <= {BANKS{1'b0}};
      param_busy_next_reg <= 1'b0;
    end else begin
      busy_next_reg       <= bank_busy_next;
      param_busy_next_reg <= param_busy_next;
    end
  end

  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (BANKS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (hold),
      .req_lanes(stay_banks_reg),
      .busy     (bank_busy_next | busy_next_reg | reserved),
      .grant    (exact_win)
  );

  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (1)
  ) u_param_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (param_hold),
      .req_lanes({NUM_PORTS{1'b1}}),
      .busy     (param_busy_next || param_busy_next_reg || param_reserved),
      .grant    (param_exact_win)
  );

  assign port_grant = port_valid & {NUM_PORTS{open_now}} & (fit | exact_win | param_exact_win);
  assign param_grant = port_grant & port_param;
  assign port_eligible = port_valid & port_room & {NUM_PORTS{open_now}};

  // the scrubber takes only cycles no port asks for or has reserved
  assign scrub_grant = scrub_req && !param_busy_reg &&
      ((port_valid & port_param) == {NUM_PORTS{1'b0}}) && !param_reserved;

  // banks that a read-modify-write granted now keeps busy next cycle
  always @(*) begin
    merge_sum = {BANKS{1'b0}};
    param_merge_sum = scrub_grant && scrub_fix;
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      merge_sum = merge_sum | resv_merge[source*BANKS+:BANKS] |
          ({BANKS{exact_win[source]}} & stay_merge_reg[source*BANKS+:BANKS]);
      if ((port_valid[source] && resv_valid_reg[source] && resv_param_reg[source] &&
          port_merge[source*LANES]) ||
          (param_exact_win[source] && stay_param_merge_reg[source])) begin
        param_merge_sum = 1'b1;
      end
    end
  end

  assign merge_busy = bank_busy_next | merge_sum;
  assign param_next = param_busy_next || param_merge_sum;

  always @(posedge clk) begin
    if (!rst_n) begin
      param_busy_reg <= 1'b0;
    end else begin
      param_busy_reg <= param_next;
    end
  end

  // follow-on reservations for the next cycle; a port served now asks for
  // its next request, guessed from the lanes its last requests moved by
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

      // A request served now is the registered one that waited or lies
      // inside its reservation, so the guess turns registered lanes and
      // the decode stays out of it. A narrower request than its reservation
      // leaves a wider guess.
      assign lanes = alternate ? last_lanes_reg[port*LANES+:LANES] :
          stay_reg[port] ? stay_lanes_reg[port*LANES+:LANES] : resv_lanes_reg[port*LANES+:LANES];

      // the lanes are turned left by the start lane and back by the reference
      // lane, which avoids a subtract between the address and the rotation
      assign start = port_start[port*3+:3];
      assign reference = alternate ? before_start_reg[port*3+:3] : last_start_reg[port*3+:3];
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

      // A request that arrives now may fit its reservation and leave, so
      // a guess keeps off only its banks outside that reservation. On the
      // banks inside, a request that does not fit waits one more cycle.
      assign wait_banks[port*BANKS+:BANKS] = stay_reg[port] ?
          {BANKS{hold[port] && !exact_win[port]}} & stay_banks_reg[port*BANKS+:BANKS] :
          {BANKS{port_valid[port] && port_room[port]}} & port_banks[port*BANKS+:BANKS] &
          ~resv_banks[port*BANKS+:BANKS];
    end
  endgenerate

  assign held = port_valid & ~port_grant & port_room & {NUM_PORTS{open_next}};
  assign follow = port_grant & port_room & {NUM_PORTS{open_next}};
  assign param_held = held & port_param;

  // a guess takes banks that stay free next cycle and that no waiting
  // request and no guess of a lower port wants
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_follow_win
      wire [    BANKS-1:0] wanted;
      wire [NUM_PORTS-1:0] held_clash;
      wire [NUM_PORTS-1:0] ahead_clash;

      assign wanted = follow_banks[port*BANKS+:BANKS];

      for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_other
        assign held_clash[other] = |(wanted & wait_banks[other*BANKS+:BANKS]);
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

    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_param_follow
      wire [NUM_PORTS-1:0] below;

      assign below = ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << port) - 1'b1;
      assign param_follow_win[port] = follow[port] && follow_param[port] && !param_next &&
          (param_held == {NUM_PORTS{1'b0}}) && ((follow & follow_param & below) == {NUM_PORTS{1'b0}});
    end
  endgenerate

  // reservation registers
  always @(posedge clk) begin
    if (!rst_n) begin
      resv_valid_reg <= {NUM_PORTS{1'b0}};
    end else begin
      resv_valid_reg <= follow_win | param_follow_win;
    end
  end

  always @(posedge clk) begin
    resv_param_reg <= follow_param;
    resv_group_reg <= follow_group;
    resv_lanes_reg <= follow_lanes;
  end

  integer slot;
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
