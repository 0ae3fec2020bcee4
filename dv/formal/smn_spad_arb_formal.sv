module smn_spad_arb_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] req,
    input logic [15:0] req_lanes,
    input logic [ 3:0] busy
);

  localparam NUM_REQ = 4;
  localparam LANES = 4;
  localparam WAIT_MAX = 7;

  logic [NUM_REQ-1:0] grant;

  smn_spad_arb #(
      .NUM_REQ(NUM_REQ),
      .LANES  (LANES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .req_lanes(req_lanes),
      .busy     (busy),
      .grant    (grant)
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // age order kept apart from the design, by how long each requester has
  // waited since it asked or was last granted; two requesters that both
  // waited WAIT_MAX cycles or more are not compared
  logic [2:0] waited_reg[NUM_REQ];

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_REQ; index++) begin
      if (!rst_n || !req[index] || grant[index]) waited_reg[index] <= '0;
      else if (waited_reg[index] != WAIT_MAX) waited_reg[index] <= waited_reg[index] + 1'b1;
    end
  end

  logic [NUM_REQ-1:0] expected;
  logic [NUM_REQ-1:0] known;

  always_comb begin
    expected = '0;
    known = '1;
    for (int index = 0; index < NUM_REQ; index++) begin
      logic blocked;
      blocked = (busy & req_lanes[index*LANES+:LANES]) != '0;
      for (int other = 0; other < NUM_REQ; other++) begin
        if (other != index && req[other] &&
            (req_lanes[other*LANES+:LANES] & req_lanes[index*LANES+:LANES]) != '0) begin
          if (waited_reg[other] == WAIT_MAX && waited_reg[index] == WAIT_MAX) known[index] = 1'b0;
          if (waited_reg[other] > waited_reg[index] ||
              (waited_reg[other] == waited_reg[index] && other < index))
            blocked = 1'b1;
        end
      end
      expected[index] = req[index] && !blocked;
    end
  end

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_grant_requested : assert ((grant & ~req) == '0);
      a_oldest_first : assert ((known & (grant ^ expected)) == '0);
    end
  end

  // exclusive ownership of each lane
  logic [LANES-1:0] seen;
  logic [LANES-1:0] overlap;

  always_comb begin
    seen = '0;
    overlap = '0;
    for (int index = 0; index < NUM_REQ; index++) begin
      if (grant[index]) begin
        overlap = overlap | (seen & req_lanes[index*LANES+:LANES]);
        seen = seen | req_lanes[index*LANES+:LANES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_one_owner : assert (overlap == '0);
      a_not_busy : assert ((seen & busy) == '0);
    end
  end

endmodule
