module smn_spad_grant #(
    parameter NUM_PORTS = 9,
    parameter GROUPS = 8,
    parameter LANES = 8,
    parameter [NUM_PORTS-1:0] MERGE_PORTS = {NUM_PORTS{1'b1}}
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              open_now,
    input  wire                              open_next,
    input  wire [             NUM_PORTS-1:0] port_valid,
    input  wire [             NUM_PORTS-1:0] port_room,
    input  wire [             NUM_PORTS-1:0] port_param,
    input  wire [             NUM_PORTS-1:0] port_carry,
    input  wire [           NUM_PORTS*3-1:0] port_group,
    input  wire [           NUM_PORTS*3-1:0] port_start,
    input  wire [       NUM_PORTS*LANES-1:0] port_lanes,
    input  wire [       NUM_PORTS*LANES-1:0] port_merge,
    input  wire [       NUM_PORTS*LANES-1:0] port_slots,
    input  wire [       NUM_PORTS*LANES-1:0] port_partial,
    input  wire [          GROUPS*LANES-1:0] bank_busy_next,
    input  wire                              param_busy_next,
    input  wire                              scrub_req,
    input  wire                              scrub_fix,
    output wire [             NUM_PORTS-1:0] port_grant,
    output wire [      NUM_PORTS*GROUPS-1:0] group_grant,
    output wire [             NUM_PORTS-1:0] param_grant,
    output wire                              scrub_grant,
    output wire [             NUM_PORTS-1:0] port_eligible,
    output wire [             NUM_PORTS-1:0] stay_param,
    output wire [           NUM_PORTS*3-1:0] stay_group,
    output wire [           NUM_PORTS*3-1:0] stay_start,
    output wire [       NUM_PORTS*LANES-1:0] stay_lanes,
    output wire [NUM_PORTS*GROUPS*LANES-1:0] stay_banks,
    output wire [       NUM_PORTS*LANES-1:0] stay_merges
);

  localparam BANKS = GROUPS * LANES;

  // guesses made in the previous cycle for the request accepted now
  reg  [      NUM_PORTS-1:0] resv_valid_reg;
  reg  [      NUM_PORTS-1:0] resv_param_reg;
  wire [      NUM_PORTS-1:0] resv_merge;
  reg  [    NUM_PORTS*3-1:0] resv_group_reg;
  reg  [    NUM_PORTS*3-1:0] resv_start_reg;
  reg  [NUM_PORTS*LANES-1:0] resv_lanes_reg;

  // requests that waited in the previous cycle, held unchanged by their ports
  reg  [      NUM_PORTS-1:0] stay_reg;
  reg  [      NUM_PORTS-1:0] stay_param_reg;
  reg  [    NUM_PORTS*3-1:0] stay_group_reg;
  reg  [    NUM_PORTS*3-1:0] stay_start_reg;
  reg  [NUM_PORTS*LANES-1:0] stay_lanes_reg;
  reg  [NUM_PORTS*BANKS-1:0] stay_banks_reg;
  wire [NUM_PORTS*LANES-1:0] stay_merge_lanes;
  wire [NUM_PORTS*BANKS-1:0] stay_merge_banks;
  wire [      NUM_PORTS-1:0] stay_param_merge;
  wire [      NUM_PORTS-1:0] stay_merge_any;

  // grants of the previous cycle, whose banks are in use in this cycle
  reg  [      NUM_PORTS-1:0] granted_reg;
  reg  [          BANKS-1:0] granted_merge_reg;
  reg                        granted_param_merge_reg;

  // the last two requests each port was granted
  reg  [    NUM_PORTS*3-1:0] last_start_reg;
  reg  [    NUM_PORTS*3-1:0] last_group_reg;
  reg  [      NUM_PORTS-1:0] last_param_reg;
  wire [      NUM_PORTS-1:0] last_merge;
  reg  [NUM_PORTS*LANES-1:0] last_lanes_reg;
  reg  [    NUM_PORTS*3-1:0] before_start_reg;

  wire [NUM_PORTS*BANKS-1:0] port_banks;
  wire [NUM_PORTS*BANKS-1:0] merge_banks;
  wire [NUM_PORTS*BANKS-1:0] resv_banks;
  wire [NUM_PORTS*BANKS-1:0] wait_banks;
  wire [      NUM_PORTS-1:0] live;
  wire [      NUM_PORTS-1:0] fit;
  wire [      NUM_PORTS-1:0] hold;
  wire [      NUM_PORTS-1:0] param_hold;
  wire [      NUM_PORTS-1:0] exact_win;
  wire [      NUM_PORTS-1:0] param_exact_win;
  wire [      NUM_PORTS-1:0] param_held;
  wire [      NUM_PORTS-1:0] served;
  wire [      NUM_PORTS-1:0] follow;
  wire [NUM_PORTS*LANES-1:0] follow_lanes;
  wire [    NUM_PORTS*3-1:0] follow_group;
  wire [    NUM_PORTS*3-1:0] follow_start;
  wire [      NUM_PORTS-1:0] follow_param;
  // only the ports that can merge keep a guess's merge flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      NUM_PORTS-1:0] follow_merge;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PORTS*BANKS-1:0] follow_banks;
  wire [      NUM_PORTS-1:0] follow_win;
  wire [      NUM_PORTS-1:0] param_follow_win;
  wire [          BANKS-1:0] reserved;
  wire                       param_reserved;
  wire [          BANKS-1:0] merge_busy;
  wire                       param_next;
  wire                       scrub_open;

  // A guess assumed that its port was served in the cycle it was made. It
  // is dropped when that port was not, so its banks go back to the waiting
  // requests at once.
  assign live = resv_valid_reg & granted_reg;

  // request decode by group, and the test against the port's guess
  genvar port;
  genvar group;
  genvar other;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fit
      wire [LANES-1:0] lanes;
      wire [LANES-1:0] merges;
      wire [LANES-1:0] carried;
      wire [      2:0] start;
      wire [LANES-1:0] resv_lanes;
      wire [LANES-1:0] resv_slots;

      assign lanes = port_lanes[port*LANES+:LANES];
      assign merges = port_merge[port*LANES+:LANES];
      assign start = port_start[port*3+:3];
      assign carried = port_carry[port] ? lanes & ~({LANES{1'b1}} << start) : {LANES{1'b0}};

      // The test runs in the request's own slot order, against the guess's
      // lanes turned back by the start lane, so the strobes of a write reach
      // the ready output without the turn of their lanes.
      assign resv_lanes = resv_lanes_reg[port*LANES+:LANES];
      assign resv_slots = (resv_lanes >> start) | (resv_lanes << (4'd8 - {1'b0, start}));

      // a guess lies in one group, so a carried request never fits one, and
      // a request merges only where its guess was counted as merging
      assign fit[port] = live[port] &&
          (resv_merge[port] || (port_partial[port*LANES+:LANES] == {LANES{1'b0}})) &&
          (port_param[port] ? resv_param_reg[port] :
          (!resv_param_reg[port] && !port_carry[port] &&
          (port_group[port*3+:3] == resv_group_reg[port*3+:3]) &&
          ((port_slots[port*LANES+:LANES] & ~resv_slots) == {LANES{1'b0}})));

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
            merges & port_banks[port*BANKS+group*LANES+:LANES];

        assign resv_home = live[port] && !resv_param_reg[port] &&
            (resv_group_reg[port*3+:3] == group);
        assign resv_banks[port*BANKS+group*LANES+:LANES] = {LANES{resv_home}} &
            resv_lanes_reg[port*LANES+:LANES];
      end
    end
  endgenerate

  integer source;

  // everything below the grant itself reads only registers, so the decode
  // of a request that arrives now ends in the ready and the registers
  always @(posedge clk) begin
    if (!rst_n) begin
      stay_reg <= {NUM_PORTS{1'b0}};
      granted_reg <= {NUM_PORTS{1'b0}};
    end else begin
      stay_reg <= port_valid & ~port_grant;
      granted_reg <= port_grant;
    end
  end

  always @(posedge clk) begin
    stay_param_reg <= port_param;
    stay_group_reg <= port_group;
    stay_start_reg <= port_start;
    stay_banks_reg <= port_banks;
  end

  // The lanes of a port without strobes or lane enables follow from its
  // start lane, so they are reset to keep synthesis from folding them into
  // the start lane and each other.
  always @(posedge clk) begin
    if (!rst_n) begin
      stay_lanes_reg <= {NUM_PORTS * LANES{1'b0}};
    end else begin
      stay_lanes_reg <= port_lanes;
    end
  end

  // merged lanes, only for the ports that can merge
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_stay_merge
      if (MERGE_PORTS[port]) begin : g_merge
        reg [LANES-1:0] merges_reg;

        always @(posedge clk) begin
          merges_reg <= port_merge[port*LANES+:LANES];
        end

        assign stay_merge_lanes[port*LANES+:LANES] = merges_reg;
      end else begin : g_whole
        assign stay_merge_lanes[port*LANES+:LANES] = {LANES{1'b0}};
      end

      assign stay_merge_banks[port*BANKS+:BANKS] = stay_banks_reg[port*BANKS+:BANKS] &
          {GROUPS{stay_merge_lanes[port*LANES+:LANES]}};
      assign stay_param_merge[port] = stay_param_reg[port] && stay_merge_lanes[port*LANES];
      assign stay_merge_any[port] = |stay_merge_lanes[port*LANES+:LANES];
    end
  endgenerate

  // the request registers, which the ports and banks read as well
  assign stay_param = stay_param_reg;
  assign stay_group = stay_group_reg;
  assign stay_start = stay_start_reg;
  assign stay_lanes = stay_lanes_reg;
  assign stay_banks = stay_banks_reg;
  assign stay_merges = stay_merge_lanes;

  // A withdrawn request may still win here. Its port is not granted, and
  // its banks stay unused for one cycle.
  assign hold = stay_reg & port_room & ~stay_param_reg & {NUM_PORTS{open_now}};
  assign param_hold = stay_reg & port_room & stay_param_reg & {NUM_PORTS{open_now}};

  reg [BANKS-1:0] reserved_sum;
  always @(*) begin
    reserved_sum = {BANKS{1'b0}};
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      reserved_sum = reserved_sum | resv_banks[source*BANKS+:BANKS];
    end
  end

  assign reserved = reserved_sum;
  assign param_reserved = |(live & resv_param_reg);

  // A read-modify-write holds its banks for the three cycles after its own.
  // The banks report the two cycles before this one, and the grants of the
  // last cycle, which use their banks now, cover the third.
  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (BANKS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (hold),
      .req_lanes(stay_banks_reg),
      .busy     (bank_busy_next | granted_merge_reg | reserved),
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
      .busy     (param_busy_next || granted_param_merge_reg || param_reserved),
      .grant    (param_exact_win)
  );

  assign port_grant = port_valid & {NUM_PORTS{open_now}} & (fit | exact_win | param_exact_win);
  assign param_grant = port_grant & port_param;
  assign port_eligible = port_valid & port_room & {NUM_PORTS{open_now}};

  // The scrubber takes only cycles that no port asks for or has a guess
  // for. The guesses count a correction wherever one could be granted, so
  // the requests that arrive now reach only the grant itself.
  assign scrub_open = scrub_req && !param_busy_next && !granted_param_merge_reg && !param_reserved &&
      (param_hold == {NUM_PORTS{1'b0}});
  assign scrub_grant = scrub_open && ((port_valid & port_param) == {NUM_PORTS{1'b0}});

  // banks that a read-modify-write granted now keeps busy; a guess that
  // allowed merging counts as merging on all its banks
  reg [BANKS-1:0] merge_sum;
  reg param_merge_sum;
  always @(*) begin
    merge_sum = {BANKS{1'b0}};
    param_merge_sum = scrub_open && scrub_fix;
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      merge_sum = merge_sum | ({BANKS{resv_merge[source]}} & resv_banks[source*BANKS+:BANKS]) |
          ({BANKS{exact_win[source]}} & stay_merge_banks[source*BANKS+:BANKS]);
      if ((live[source] && resv_param_reg[source] && resv_merge[source]) ||
          (param_exact_win[source] && stay_param_merge[source])) begin
        param_merge_sum = 1'b1;
      end
    end
  end

  assign merge_busy = bank_busy_next | granted_merge_reg | merge_sum;
  assign param_next = param_busy_next || granted_param_merge_reg || param_merge_sum;

  reg [BANKS-1:0] merge_granted;
  reg param_merge_granted;
  always @(*) begin
    merge_granted = {BANKS{1'b0}};
    param_merge_granted = scrub_grant && scrub_fix;
    for (source = 0; source < NUM_PORTS; source = source + 1) begin
      merge_granted = merge_granted |
          ({BANKS{port_grant[source]}} & merge_banks[source*BANKS+:BANKS]);
      if (param_grant[source] && port_merge[source*LANES]) begin
        param_merge_granted = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_merge_reg       <= {BANKS{1'b0}};
      granted_param_merge_reg <= 1'b0;
    end else begin
      granted_merge_reg       <= merge_granted;
      granted_param_merge_reg <= param_merge_granted;
    end
  end

  // Guesses for the next cycle. A port that won a waiting grant or holds a
  // live guess is taken to be served now, so the guess never waits for the
  // decode or the fit test of the request that arrives.
  assign served = exact_win | param_exact_win | live;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_follow
      wire             alternate;
      wire             current_param;
      wire [      2:0] current_group;
      wire [      2:0] current_start;
      wire [LANES-1:0] current_lanes;
      wire [      2:0] reference;
      wire [      2:0] base;
      wire [      2:0] step;
      wire [LANES-1:0] lanes;
      wire [LANES-1:0] turned;

      assign current_param = stay_reg[port] ? stay_param_reg[port] : resv_param_reg[port];
      assign current_group = stay_reg[port] ? stay_group_reg[port*3+:3] : resv_group_reg[port*3+:3];
      assign current_start = stay_reg[port] ? stay_start_reg[port*3+:3] : resv_start_reg[port*3+:3];
      assign current_lanes = stay_reg[port] ? stay_lanes_reg[port*LANES+:LANES] :
          resv_lanes_reg[port*LANES+:LANES];

      // a port that went to another group or store than its last request
      // is taken to alternate between two streams of the same stride, such
      // as the DMA's weight and load writes, so its next request is the
      // last one moved by that stride
      assign alternate = (current_param != last_param_reg[port]) ||
          (!current_param && (current_group != last_group_reg[port*3+:3]));

      // the lanes are turned left by the start lane and back by the
      // reference lane, which keeps a subtract off the lanes
      assign lanes = alternate ? last_lanes_reg[port*LANES+:LANES] : current_lanes;
      assign reference = alternate ? before_start_reg[port*3+:3] : last_start_reg[port*3+:3];
      assign base = alternate ? last_start_reg[port*3+:3] : current_start;
      assign turned = (lanes << current_start) | (lanes >> (4'd8 - {1'b0, current_start}));
      assign follow_lanes[port*LANES+:LANES] = (turned >> reference) |
          (turned << (4'd8 - {1'b0, reference}));
      assign step = current_start - reference;
      assign follow_start[port*3+:3] = base + step;
      assign follow_group[port*3+:3] = alternate ? last_group_reg[port*3+:3] : current_group;
      assign follow_param[port] = alternate ? last_param_reg[port] : current_param;
      assign follow_merge[port] = (stay_reg[port] && !alternate) ? stay_merge_any[port] :
          last_merge[port];

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign follow_banks[port*BANKS+group*LANES+:LANES] =
            {LANES{!follow_param[port] && (follow_group[port*3+:3] == group)}} &
            follow_lanes[port*LANES+:LANES];
      end

      assign wait_banks[port*BANKS+:BANKS] = {BANKS{hold[port] && !exact_win[port]}} &
          stay_banks_reg[port*BANKS+:BANKS];
    end
  endgenerate

  assign follow = served & port_room & {NUM_PORTS{open_next}};
  assign param_held = param_hold & ~param_exact_win;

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

  // guess registers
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
    resv_start_reg <= follow_start;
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

  // merge state of the guesses, only for the ports that can merge
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_resv_merge
      if (MERGE_PORTS[port]) begin : g_merge
        reg resv_merge_reg;
        reg last_merge_reg;

        always @(posedge clk) begin
          resv_merge_reg <= follow_merge[port];
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            last_merge_reg <= 1'b0;
          end else if (port_grant[port]) begin
            last_merge_reg <= |port_merge[port*LANES+:LANES];
          end
        end

        assign resv_merge[port] = resv_merge_reg;
        assign last_merge[port] = last_merge_reg;
      end else begin : g_whole
        assign resv_merge[port] = 1'b0;
        assign last_merge[port] = 1'b0;
      end
    end
  endgenerate

endmodule
