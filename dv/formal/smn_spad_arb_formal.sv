module smn_spad_arb_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] req,
    input logic [15:0] req_lanes,
    input logic [ 3:0] busy,
    input logic [ 3:0] confirm
);

  localparam NUM_REQ = 4;
  localparam LANES = 4;

  logic [NUM_REQ-1:0] grant;
  logic [NUM_REQ-1:0] head;

  smn_spad_arb #(
      .NUM_REQ(NUM_REQ),
      .LANES  (LANES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .req_lanes(req_lanes),
      .busy     (busy),
      .confirm  (confirm),
      .grant    (grant),
      .head     (head)
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // round-robin order, kept apart from the design: the pointer moves past
  // the first requester once its grant is confirmed
  logic [1:0] pointer_reg;
  logic [1:0] first;
  logic       first_found;

  always_comb begin
    first = '0;
    first_found = 1'b0;
    for (int distance = 0; distance < NUM_REQ; distance++) begin
      if (!first_found && req[2'(pointer_reg+distance)]) begin
        first = 2'(pointer_reg + distance);
        first_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pointer_reg <= '0;
    else if (first_found && grant[first] && confirm[first]) pointer_reg <= first + 1'b1;
  end

  wire first_free = (req_lanes[first*LANES+:LANES] & busy) == '0;

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_first_served : assert (!(first_found && first_free) || grant[first]);
      a_grant_requested : assert ((grant & ~req) == '0);
      a_head : assert (head == (first_found ? NUM_REQ'(1) << first : '0));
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
