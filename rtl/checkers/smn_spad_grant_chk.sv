module smn_spad_grant_chk #(
    parameter NUM_PORTS  = 9,
    parameter GROUPS     = 8,
    parameter LANES      = 8,
    // cycles a head waits at most while it is eligible
    parameter WAIT_BOUND = 20
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [             NUM_PORTS-1:0] port_hold,
    input logic [             NUM_PORTS-1:0] port_param,
    input logic [NUM_PORTS*GROUPS*LANES-1:0] port_banks,
    input logic [          GROUPS*LANES-1:0] bank_busy,
    input logic                              param_busy,
    input logic                              scrub_req,
    input logic [             NUM_PORTS-1:0] port_grant,
    input logic [             NUM_PORTS-1:0] param_grant,
    input logic                              scrub_grant
);

  localparam BANKS = GROUPS * LANES;

  logic [BANKS-1:0] granted;
  logic [BANKS-1:0] overlap;

  always_comb begin
    granted = '0;
    overlap = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_grant[port] && !port_param[port]) begin
        overlap |= granted & port_banks[port*BANKS+:BANKS];
        granted |= port_banks[port*BANKS+:BANKS];
      end
    end
  end

  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) (port_grant & ~port_hold) == '0);

  a_grant_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0 && $onehot0(
      {param_grant, scrub_grant}
  ));

  a_grant_param :
  assert property (@(posedge clk) disable iff (!rst_n) param_grant == (port_grant & port_param));

  a_grant_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) (granted & bank_busy) == '0);

  a_grant_param_free :
  assert property (@(posedge clk) disable iff (!rst_n) (|param_grant || scrub_grant) |-> !param_busy);

  // the scrubber waits for every eligible head of the parameter store
  a_grant_scrub_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_grant |-> scrub_req && (port_hold & port_param) == '0);

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic [5:0] wait_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || !port_hold[port] || port_grant[port]) wait_reg <= '0;
        else if (wait_reg != '1) wait_reg <= wait_reg + 1'b1;
      end

      a_grant_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) wait_reg <= WAIT_BOUND);
    end
  endgenerate

endmodule

bind smn_spad_grant smn_spad_grant_chk #(
    .NUM_PORTS(NUM_PORTS),
    .GROUPS   (GROUPS),
    .LANES    (LANES)
) u_grant_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_hold  (port_hold),
    .port_param (port_param),
    .port_banks (port_banks),
    .bank_busy  (bank_busy),
    .param_busy (param_busy),
    .scrub_req  (scrub_req),
    .port_grant (port_grant),
    .param_grant(param_grant),
    .scrub_grant(scrub_grant)
);
