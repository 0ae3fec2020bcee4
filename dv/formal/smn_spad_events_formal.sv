`include "smn_defs.vh"

module smn_spad_events_formal (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                       1:0] push,
    input logic [       2*`SMN_SPAD_AW-1:0] push_addr,
    input logic                              ev_ready,
    input logic                              watch,
    input logic                              watch_source
);

  localparam NUM_SRC = 2;
  localparam DEPTH = 2;
  localparam SEQ_W = 3;
  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam SAW = `SMN_SPAD_AW;
  localparam UNIT_W = `SMN_UNIT_W;

  // distinct units tell the sources apart at the output
  localparam [NUM_SRC*UNIT_W-1:0] SRC_UNIT = {`SMN_UNIT_SCRUBBER, `SMN_UNIT_ARRAY};
  localparam [NUM_SRC*`SMN_CODE_W-1:0] SRC_CODE = {
    `SMN_EV_SCRUB_DOUBLE, `SMN_EV_ECC_DOUBLE
  };

  logic [NUM_SRC*COUNT_W-1:0] count;
  logic [          SEQ_W-1:0] posted;
  logic [          SEQ_W-1:0] taken;
  logic                       ev_valid;
  logic [    `SMN_CODE_W-1:0] ev_code;
  logic [         UNIT_W-1:0] ev_unit;
  logic [    `SMN_AXI_AW-1:0] ev_addr;

  smn_spad_events #(
      .NUM_SRC (NUM_SRC),
      .DEPTH   (DEPTH),
      .SEQ_W   (SEQ_W),
      .SRC_UNIT(SRC_UNIT),
      .SRC_CODE(SRC_CODE)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_addr(push_addr),
      .count    (count),
      .posted   (posted),
      .taken    (taken),
      .ev_valid (ev_valid),
      .ev_ready (ev_ready),
      .ev_code  (ev_code),
      .ev_unit  (ev_unit),
      .ev_addr  (ev_addr)
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // the scratchpad pushes only into a queue with room
  genvar source;
  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_room
      always_ff @(posedge clk) if (push[source]) assume (count[source*COUNT_W+:COUNT_W] < DEPTH);

      // ordering does not depend on the address, so two bits of it are enough
      always_ff @(posedge clk) assume (push_addr[source*SAW+2+:SAW-2] == '0);
    end
  endgenerate

  wire take = ev_valid && ev_ready;
  wire queued = count != '0;

  // events posted and not taken, and one watched event with the number of
  // events posted ahead of it, lower sources first within a cycle
  logic [SEQ_W-1:0] inflight_reg;
  logic             armed_reg;
  logic [SEQ_W-1:0] ahead_reg;
  logic [  SAW-1:0] watched_addr_reg;
  logic [UNIT_W-1:0] watched_unit_reg;
  logic [`SMN_CODE_W-1:0] watched_code_reg;
  logic             free_queued_reg;

  logic [SEQ_W-1:0] below;
  always_comb begin
    below = '0;
    for (int index = 0; index < NUM_SRC; index++) begin
      if (index < int'(watch_source)) below = below + SEQ_W'(push[index]);
    end
  end

  wire watch_now = watch && push[watch_source];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg    <= '0;
      armed_reg       <= 1'b0;
      free_queued_reg <= 1'b0;
    end else begin
      inflight_reg <= inflight_reg + SEQ_W'(push[0]) + SEQ_W'(push[1]) -
          SEQ_W'(take);
      free_queued_reg <= (!ev_valid || ev_ready) && queued;
      if (armed_reg) begin
        if (take) begin
          if (ahead_reg == '0) armed_reg <= 1'b0;
          else ahead_reg <= ahead_reg - 1'b1;
        end
      end else if (watch_now) begin
        armed_reg        <= 1'b1;
        ahead_reg        <= inflight_reg - SEQ_W'(take) + below;
        watched_addr_reg <= push_addr[watch_source*SAW+:SAW];
        watched_unit_reg <= SRC_UNIT[watch_source*UNIT_W+:UNIT_W];
        watched_code_reg <= SRC_CODE[watch_source*`SMN_CODE_W+:`SMN_CODE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_counted : assert (posted - taken == inflight_reg);
      a_none_invented : assert (!ev_valid || inflight_reg != '0);
      a_oldest_first : assert (!(armed_reg && ahead_reg == '0 && ev_valid) ||
          (ev_addr == {{(`SMN_AXI_AW - SAW){1'b0}}, watched_addr_reg} &&
           ev_unit == watched_unit_reg && ev_code == watched_code_reg));
      a_kept : assert (!armed_reg || ahead_reg < inflight_reg);
      a_no_stall : assert (!free_queued_reg || ev_valid);
    end
  end

endmodule
