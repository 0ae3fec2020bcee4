`include "smn_defs.vh"

module smn_layernorm_norm (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       enable,
    input  wire [`SMN_LN_CHUNK_W-1:0] row_chunks,
    input  wire [`SMN_LN_SHIFT_W-1:0] shift,
    input  wire                       row_valid,
    input  wire [  `SMN_LN_SUM_W-1:0] row_sum,
    input  wire [ `SMN_LN_ROOT_W-2:0] row_root,
    output wire                       row_take,
    output wire                       chunk_free,
    output wire                       buf_rd_en,
    output wire [                5:0] buf_rd_addr,
    input  wire [  2*`SMN_AXI_DW-1:0] buf_rd_data,
    output wire                       gamma_rd_en,
    output wire [                4:0] gamma_rd_addr,
    input  wire [    `SMN_AXI_DW-1:0] gamma_rd_data,
    output wire                       beta_rd_en,
    output wire [                4:0] beta_rd_addr,
    input  wire [    `SMN_AXI_DW-1:0] beta_rd_data,
    output wire                       busy,
    output wire [                3:0] out_fill,
    output wire [  2*`SMN_AXI_DW-1:0] out_data,
    input  wire                       out_pop
);

  localparam SUM_W = `SMN_LN_SUM_W;
  // r stays below 2^31, so its top bit is left out
  localparam ROOT_W = `SMN_LN_ROOT_W - 1;
  localparam CHUNK_W = `SMN_LN_CHUNK_W;
  localparam SHIFT_W = `SMN_LN_SHIFT_W;
  localparam LANES = `SMN_AXI_DW / 8;
  localparam HALF_W = `SMN_AXI_DW;
  localparam CHUNK_BITS = 2 * `SMN_AXI_DW;
  localparam PRODUCT_W = 46;
  localparam COPIES = LANES / 8;

  // shifts of 45 and more round every product to zero
  localparam [SHIFT_W-1:0] SHIFT_MAX = 6'd45;

  // issue, buffer read, lane inputs, eight lane stages
  localparam LAST = 10;
  localparam SUM_AT = 2;
  localparam GAMMA_AT = 2;
  localparam ROOT_AT = 3;
  localparam BETA_AT = 8;

  localparam OUT_DEPTH = 8;
  localparam OUT_PTR_W = 3;

  integer k;
  genvar lane;

  // rounding constants of the step
  // each group of eight lanes reads copies of its own, which synthesis must
  // keep apart, to keep the loads of the rounding adders low
  reg [SHIFT_W-1:0] shift_reg;
  (* keep *)
  reg [COPIES*PRODUCT_W-1:0] round_half_reg;
  (* keep *)
  reg [COPIES*PRODUCT_W-1:0] round_down_reg;

  wire [SHIFT_W-1:0] shift_used = (shift > SHIFT_MAX) ? SHIFT_MAX : shift;
  wire    [PRODUCT_W-1:0] round_half = (shift_used == {SHIFT_W{1'b0}}) ? {PRODUCT_W{1'b0}} :
                                       {{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (shift_used - 1'b1);
  wire [PRODUCT_W-1:0] round_down = (shift_used == {SHIFT_W{1'b0}}) ? {PRODUCT_W{1'b0}} :
                                    round_half - 1'b1;

  always @(posedge clk) begin
    shift_reg      <= shift_used;
    round_half_reg <= {COPIES{round_half}};
    round_down_reg <= {COPIES{round_down}};
  end

  // chunk issue, two halves of 32 elements each
  reg                second_reg;
  reg  [CHUNK_W-2:0] chunk_reg;
  reg  [        5:0] buf_ptr_reg;
  reg  [OUT_PTR_W:0] flight_reg;
  reg  [OUT_PTR_W:0] fill_reg;

  wire               room = (flight_reg + fill_reg) < OUT_DEPTH[OUT_PTR_W:0];
  wire               start = enable && !second_reg && row_valid && room;
  wire               issue = start || second_reg;
  wire               chunk_last = ({1'b0, chunk_reg} == row_chunks - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      second_reg  <= 1'b0;
      chunk_reg   <= {(CHUNK_W - 1) {1'b0}};
      buf_ptr_reg <= 6'd0;
    end else begin
      second_reg <= start;
      if (second_reg) begin
        buf_ptr_reg <= buf_ptr_reg + 1'b1;
        chunk_reg   <= chunk_last ? {(CHUNK_W - 1) {1'b0}} : chunk_reg + 1'b1;
      end
    end
  end

  assign row_take    = second_reg && chunk_last;
  assign chunk_free  = second_reg;
  assign buf_rd_en   = issue;
  assign buf_rd_addr = buf_ptr_reg;

  // stage pipeline, indexed by cycles after the issue
  reg [LAST:1] valid_pipe_reg;
  reg [LAST:1] half_pipe_reg;
  reg [   4:0] entry_pipe_reg[1:BETA_AT];
  reg [ SUM_W-1:0] sum_pipe_reg[1:SUM_AT];
  reg [ROOT_W-1:0] root_pipe_reg[1:ROOT_AT];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe_reg <= {LAST{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LAST-1:1], issue};
    end
  end

  always @(posedge clk) begin
    half_pipe_reg     <= {half_pipe_reg[LAST-1:1], second_reg};
    entry_pipe_reg[1] <= {chunk_reg, second_reg};
    sum_pipe_reg[1]   <= row_sum;
    root_pipe_reg[1]  <= row_root;
    for (k = 2; k <= BETA_AT; k = k + 1) begin
      entry_pipe_reg[k] <= entry_pipe_reg[k-1];
    end
    for (k = 2; k <= SUM_AT; k = k + 1) begin
      sum_pipe_reg[k] <= sum_pipe_reg[k-1];
    end
    for (k = 2; k <= ROOT_AT; k = k + 1) begin
      root_pipe_reg[k] <= root_pipe_reg[k-1];
    end
  end

  // gamma and beta are read just before the lane stages that use them
  assign gamma_rd_en   = valid_pipe_reg[GAMMA_AT];
  assign gamma_rd_addr = entry_pipe_reg[GAMMA_AT];
  assign beta_rd_en    = valid_pipe_reg[BETA_AT];
  assign beta_rd_addr  = entry_pipe_reg[BETA_AT];

  // lane inputs
  // the low six bits of H*x - S1, alike in every lane
  reg [HALF_W-1:0] x_reg;
  reg [       5:0] centre_low_reg;

  always @(posedge clk) begin
    x_reg <= half_pipe_reg[1] ? buf_rd_data[CHUNK_BITS-1:HALF_W] : buf_rd_data[HALF_W-1:0];
    centre_low_reg <= 6'd0 - sum_pipe_reg[SUM_AT][5:0];
  end

  wire [HALF_W-1:0] lane_result;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      smn_layernorm_lane #(
          .PRODUCT_W(PRODUCT_W)
      ) u_lane (
          .clk       (clk),
          .x         (x_reg[lane*8+:8]),
          .gamma     (gamma_rd_data[lane*8+:8]),
          .beta      (beta_rd_data[lane*8+:8]),
          .row_chunks(row_chunks),
          .row_sum   (sum_pipe_reg[SUM_AT]),
          .centre_low(centre_low_reg),
          .root      (root_pipe_reg[ROOT_AT]),
          .round_down(round_down_reg[(lane/8)*PRODUCT_W+:PRODUCT_W]),
          .round_half(round_half_reg[(lane/8)*PRODUCT_W+:PRODUCT_W]),
          .shift     (shift_reg),
          .result    (lane_result[lane*8+:8])
      );
    end
  endgenerate

  // chunk assembly and output buffer
  reg  [    HALF_W-1:0] lower_reg;
  reg  [CHUNK_BITS-1:0] out_mem_reg                                        [0:OUT_DEPTH-1];
  reg  [ OUT_PTR_W-1:0] wr_ptr_reg;
  reg  [ OUT_PTR_W-1:0] rd_ptr_reg;

  wire                  push = valid_pipe_reg[LAST] && half_pipe_reg[LAST];

  always @(posedge clk) begin
    if (valid_pipe_reg[LAST] && !half_pipe_reg[LAST]) begin
      lower_reg <= lane_result;
    end
    if (push) begin
      out_mem_reg[wr_ptr_reg] <= {lane_result, lower_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {OUT_PTR_W{1'b0}};
      rd_ptr_reg <= {OUT_PTR_W{1'b0}};
      fill_reg   <= {(OUT_PTR_W + 1) {1'b0}};
      flight_reg <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (out_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      fill_reg   <= fill_reg + {{OUT_PTR_W{1'b0}}, push} - {{OUT_PTR_W{1'b0}}, out_pop};
      flight_reg <= flight_reg + {{OUT_PTR_W{1'b0}}, start} - {{OUT_PTR_W{1'b0}}, push};
    end
  end

  assign out_fill = fill_reg;
  assign out_data = out_mem_reg[rd_ptr_reg];
  assign busy      = second_reg || (valid_pipe_reg != {LAST{1'b0}}) ||
                     (fill_reg != {(OUT_PTR_W + 1) {1'b0}});

endmodule
