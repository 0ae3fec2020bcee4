module smn_spad_arb #(
    parameter NUM_REQ = 8,
    parameter LANES   = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [      NUM_REQ-1:0] req,
    input  wire [NUM_REQ*LANES-1:0] req_lanes,
    input  wire [        LANES-1:0] busy,
    output reg  [      NUM_REQ-1:0] grant
);

  // older_reg[other*NUM_REQ+requester] is set while other has waited longer
  reg     [NUM_REQ*NUM_REQ-1:0] older_reg;
  reg     [NUM_REQ*NUM_REQ-1:0] older_next;
  reg                           blocked;

  // every older requester keeps its lanes from those behind it, granted or
  // not, so the oldest one only waits for a read-modify-write to release
  // its banks and is never overtaken
  integer                       requester;
  integer                       other;
  always @(*) begin
    grant = {NUM_REQ{1'b0}};
    for (requester = 0; requester < NUM_REQ; requester = requester + 1) begin
      blocked = |(busy & req_lanes[requester*LANES+:LANES]);
      for (other = 0; other < NUM_REQ; other = other + 1) begin
        if (older_reg[other*NUM_REQ+requester] && req[other] &&
            (|(req_lanes[other*LANES+:LANES] & req_lanes[requester*LANES+:LANES]))) begin
          blocked = 1'b1;
        end
      end
      grant[requester] = req[requester] && !blocked;
    end
  end

  // A requester that is granted or not waiting falls behind every one that
  // still waits, so the next request of a port that asks in every cycle
  // starts at the back. Two that start waiting in the same cycle keep the
  // order of their index.
  wire [NUM_REQ-1:0] waiting = req & ~grant;

  always @(*) begin
    for (requester = 0; requester < NUM_REQ; requester = requester + 1) begin
      for (other = 0; other < NUM_REQ; other = other + 1) begin
        if (other == requester) begin
          older_next[other*NUM_REQ+requester] = 1'b0;
        end else if (waiting[other] && waiting[requester]) begin
          older_next[other*NUM_REQ+requester] = older_reg[other*NUM_REQ+requester];
        end else if (waiting[other] || waiting[requester]) begin
          older_next[other*NUM_REQ+requester] = waiting[other];
        end else begin
          older_next[other*NUM_REQ+requester] = other < requester;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (requester = 0; requester < NUM_REQ; requester = requester + 1) begin
        for (other = 0; other < NUM_REQ; other = other + 1) begin
          older_reg[other*NUM_REQ+requester] <= other < requester;
        end
      end
    end else begin
      older_reg <= older_next;
    end
  end

endmodule
