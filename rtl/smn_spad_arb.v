module smn_spad_arb #(
    parameter NUM_REQ = 8,
    parameter LANES   = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [      NUM_REQ-1:0] req,
    input  wire [NUM_REQ*LANES-1:0] req_lanes,
    input  wire [        LANES-1:0] busy,
    input  wire [      NUM_REQ-1:0] confirm,
    output reg  [      NUM_REQ-1:0] grant,
    output wire [      NUM_REQ-1:0] head
);

  localparam PTR_W = $clog2(NUM_REQ);
  localparam [PTR_W:0] LAST = NUM_REQ - 1;

  reg     [          PTR_W-1:0] ptr_reg;
  reg     [          PTR_W-1:0] ptr_next;
  reg     [NUM_REQ*NUM_REQ-1:0] ahead;
  reg     [        NUM_REQ-1:0] first;
  reg     [          PTR_W-1:0] first_index;
  reg     [            PTR_W:0] distance_ahead;
  reg     [            PTR_W:0] distance_behind;
  reg                           blocked;
  reg                           preceded;

  // every requester reserves its lanes for those behind it in round-robin
  // order, granted or not, so the first one only waits for a
  // read-modify-write to release its banks and is never overtaken
  integer                       requester;
  integer                       other;
  always @(*) begin
    for (requester = 0; requester < NUM_REQ; requester = requester + 1) begin
      for (other = 0; other < NUM_REQ; other = other + 1) begin
        distance_ahead = (other[PTR_W:0] < {1'b0, ptr_reg}) ?
            other[PTR_W:0] + NUM_REQ[PTR_W:0] - {1'b0, ptr_reg} : other[PTR_W:0] - {1'b0, ptr_reg};
        distance_behind = (requester[PTR_W:0] < {1'b0, ptr_reg}) ?
            requester[PTR_W:0] + NUM_REQ[PTR_W:0] - {1'b0, ptr_reg} :
            requester[PTR_W:0] - {1'b0, ptr_reg};
        ahead[other*NUM_REQ+requester] = distance_ahead < distance_behind;
      end
    end
  end

  always @(*) begin
    grant = {NUM_REQ{1'b0}};
    first = {NUM_REQ{1'b0}};
    for (requester = 0; requester < NUM_REQ; requester = requester + 1) begin
      blocked  = |(busy & req_lanes[requester*LANES+:LANES]);
      preceded = 1'b0;
      for (other = 0; other < NUM_REQ; other = other + 1) begin
        if (ahead[other*NUM_REQ+requester] && req[other]) begin
          preceded = 1'b1;
          if (|(req_lanes[other*LANES+:LANES] & req_lanes[requester*LANES+:LANES])) begin
            blocked = 1'b1;
          end
        end
      end
      grant[requester] = req[requester] && !blocked;
      first[requester] = req[requester] && !preceded;
    end
  end

  assign head = first;

  // pointer moves past the first requester once it is served; a grant
  // that another arbiter did not confirm leaves it first
  always @(*) begin
    first_index = {PTR_W{1'b0}};
    for (requester = 0; requester < NUM_REQ; requester = requester + 1) begin
      if (first[requester]) begin
        first_index = first_index | requester[PTR_W-1:0];
      end
    end
    ptr_next = ptr_reg;
    if (|(first & grant & confirm)) begin
      ptr_next = ({1'b0, first_index} == LAST) ? {PTR_W{1'b0}} : first_index + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {PTR_W{1'b0}};
    end else begin
      ptr_reg <= ptr_next;
    end
  end

endmodule
