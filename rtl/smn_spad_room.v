module smn_spad_room #(
    parameter DEPTH   = 8,
    parameter COUNT_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [COUNT_W-1:0] count_next,
    input  wire [        2:0] inflight_next,
    input  wire               other_room,
    output wire               room
);

  localparam SUM_W = COUNT_W + 2;

  reg              room_reg;
  wire [SUM_W-1:0] pending_next;

  // entries queued in the next cycle and events still to come from the
  // requests of the port in the bank pipeline, this cycle's grant included
  assign pending_next = {2'b00, count_next} + {{(SUM_W - 3) {1'b0}}, inflight_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg <= 1'b1;
    end else begin
      room_reg <= (pending_next < DEPTH) && other_room;
    end
  end

  assign room = room_reg;

endmodule
