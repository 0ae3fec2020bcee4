module smn_spad_arb_chk #(
    parameter NUM_REQ = 8,
    parameter LANES   = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      NUM_REQ-1:0] req,
    input logic [NUM_REQ*LANES-1:0] req_lanes,
    input logic [        LANES-1:0] busy,
    input logic [      NUM_REQ-1:0] confirm,
    input logic [      NUM_REQ-1:0] grant,
    input logic [      NUM_REQ-1:0] head
);

  // round-robin order, kept apart from the design: the pointer moves past
  // the first requester once its grant is confirmed
  int               pointer_reg;
  int               first;
  logic             first_found;
  logic [LANES-1:0] owned;
  logic [LANES-1:0] overlap;

  always_comb begin
    first = 0;
    first_found = 1'b0;
    for (int distance = 0; distance < NUM_REQ; distance++) begin
      if (!first_found && req[(pointer_reg+distance)%NUM_REQ]) begin
        first = (pointer_reg + distance) % NUM_REQ;
        first_found = 1'b1;
      end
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

  always_ff @(posedge clk) begin
    if (!rst_n) pointer_reg <= 0;
    else if (first_found && grant[first] && confirm[first]) pointer_reg <= (first + 1) % NUM_REQ;
  end

  // one owner for each lane, never a busy one
  a_arb_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0 && (owned & busy) == '0);

  a_arb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  // the first requester waits only for its busy lanes
  a_arb_first_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_found && (req_lanes[first*LANES+:LANES] & busy) == '0 |-> grant[first]);

  a_arb_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      head == (first_found ? NUM_REQ'(1) << first : '0));

  c_arb_first_busy :
  cover property (@(posedge clk) disable iff (!rst_n) first_found && !grant[first]);

  c_arb_unconfirmed :
  cover property (@(posedge clk) disable iff (!rst_n) first_found && grant[first] && !confirm[first]);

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
    .confirm  (confirm),
    .grant    (grant),
    .head     (head)
);
