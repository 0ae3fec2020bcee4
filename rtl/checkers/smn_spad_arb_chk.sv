module smn_spad_arb_chk #(
    parameter NUM_REQ = 8,
    parameter LANES   = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      NUM_REQ-1:0] req,
    input logic [NUM_REQ*LANES-1:0] req_lanes,
    input logic [        LANES-1:0] busy,
    input logic [      NUM_REQ-1:0] grant
);

  // age order kept apart from the design, by the cycle in which each
  // requester started to wait; a grant ends the wait
  int                 cycle_reg;
  int                 since_reg [NUM_REQ];
  logic               older     [NUM_REQ] [NUM_REQ];
  logic [NUM_REQ-1:0] expected;
  logic [NUM_REQ-1:0] behind;
  logic [  LANES-1:0] owned;
  logic [  LANES-1:0] overlap;

  always_ff @(posedge clk) begin
    cycle_reg <= cycle_reg + 1;
    for (int index = 0; index < NUM_REQ; index++) begin
      if (!rst_n || !req[index] || grant[index]) since_reg[index] <= cycle_reg + 1;
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_REQ; index++) begin
      for (int other = 0; other < NUM_REQ; other++) begin
        older[other][index] = since_reg[other] < since_reg[index] ||
            (since_reg[other] == since_reg[index] && other < index);
      end
    end
    expected = '0;
    behind   = '0;
    for (int index = 0; index < NUM_REQ; index++) begin
      logic blocked;
      blocked = (busy & req_lanes[index*LANES+:LANES]) != '0;
      for (int other = 0; other < NUM_REQ; other++) begin
        if (other != index && req[other] && older[other][index] &&
            (req_lanes[other*LANES+:LANES] & req_lanes[index*LANES+:LANES]) != '0) begin
          blocked = 1'b1;
          behind[index] = req[index];
        end
      end
      expected[index] = req[index] && !blocked;
    end
    owned   = '0;
    overlap = '0;
    for (int index = 0; index < NUM_REQ; index++) begin
      if (grant[index]) begin
        overlap = overlap | (owned & req_lanes[index*LANES+:LANES]);
        owned   = owned | req_lanes[index*LANES+:LANES];
      end
    end
  end

  // one owner for each lane, never a busy one
  a_arb_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0 && (owned & busy) == '0);

  // a requester waits only for busy lanes and for older requesters on its lanes
  a_arb_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) grant == expected);

  c_arb_behind_older :
  cover property (@(posedge clk) disable iff (!rst_n) (behind & ~grant) != '0);

  c_arb_busy :
  cover property (@(posedge clk) disable iff (!rst_n) (req & ~behind & ~grant) != '0);

endmodule

bind smn_spad_arb smn_spad_arb_chk #(
    .NUM_REQ(NUM_REQ),
    .LANES  (LANES)
) u_arb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .req_lanes(req_lanes),
    .busy     (busy),
    .grant    (grant)
);
