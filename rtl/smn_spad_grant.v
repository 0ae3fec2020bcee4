module smn_spad_grant #(
    parameter NUM_PORTS = 9,
    parameter GROUPS = 8,
    parameter LANES = 8
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [             NUM_PORTS-1:0] port_hold,
    input  wire [             NUM_PORTS-1:0] port_param,
    input  wire [NUM_PORTS*GROUPS*LANES-1:0] port_banks,
    input  wire [          GROUPS*LANES-1:0] bank_busy,
    input  wire                              param_busy,
    input  wire                              scrub_req,
    output wire [             NUM_PORTS-1:0] port_grant,
    output wire [             NUM_PORTS-1:0] param_grant,
    output wire                              scrub_grant
);

  localparam BANKS = GROUPS * LANES;

  wire [NUM_PORTS-1:0] bank_win;
  wire [NUM_PORTS-1:0] param_win;
  wire [NUM_PORTS-1:0] param_hold;

  assign param_hold = port_hold & port_param;

  // A read-modify-write holds its banks for the three cycles after its
  // grant, which the banks report from registers.
  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (BANKS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (port_hold & ~port_param),
      .req_lanes(port_banks),
      .busy     (bank_busy),
      .grant    (bank_win)
  );

  smn_spad_arb #(
      .NUM_REQ(NUM_PORTS),
      .LANES  (1)
  ) u_param_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (param_hold),
      .req_lanes({NUM_PORTS{1'b1}}),
      .busy     (param_busy),
      .grant    (param_win)
  );

  // the scrubber takes the store only when no port asks for it
  assign scrub_grant = scrub_req && !param_busy && (param_hold == {NUM_PORTS{1'b0}});

  assign port_grant  = bank_win | param_win;
  assign param_grant = param_win;

endmodule
