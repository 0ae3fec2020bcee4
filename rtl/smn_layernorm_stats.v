`include "smn_defs.vh"

module smn_layernorm_stats (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire [`SMN_LN_CHUNK_W-1:0] row_chunks,
    input  wire                       in_valid,
    input  wire                       in_last,
    input  wire [  2*`SMN_AXI_DW-1:0] in_data,
    output wire                       out_valid,
    output wire [  `SMN_LN_SUM_W-1:0] out_sum,
    output wire [  `SMN_LN_VAR_W-1:0] out_var
);

  localparam SUM_W = `SMN_LN_SUM_W;
  localparam VAR_W = `SMN_LN_VAR_W;
  localparam CHUNK_W = `SMN_LN_CHUNK_W;
  localparam BYTES = 2 * `SMN_AXI_DW / 8;
  localparam PAIRS = BYTES / 2;
  localparam GROUPS = PAIRS / 4;
  localparam HALVES = 2;

  // sums and sums of squares, widths of 2, 8, 32 and up to 1,024 elements
  localparam PAIR_W = 9;
  localparam PAIR_SQ_W = 16;
  localparam GROUP_W = 11;
  localparam GROUP_SQ_W = 18;
  localparam HALF_W = 13;
  localparam HALF_SQ_W = 20;
  localparam SQ_W = 25;
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam CROSS_W = SUM_W;
  localparam TERM_W = VAR_W + 1;

  genvar pair;
  genvar group;
  genvar half;

  // a square has the parity of its root, so every sum of squares takes bit 0
  // from the matching sum and registers only the bits above it

  // stage 1, pairs
  reg                        pair_valid_reg;
  reg                        pair_last_reg;
  wire [   PAIRS*PAIR_W-1:0] pair_sum;
  wire [PAIRS*PAIR_SQ_W-1:0] pair_sq;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_last_reg <= 1'b0;
    end else begin
      pair_last_reg <= in_last;
    end
  end

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire signed [          7:0] left = in_data[16*pair+:8];
      wire signed [          7:0] right = in_data[16*pair+8+:8];
      wire signed [         15:0] left_sq = left * left;
      wire signed [         15:0] right_sq = right * right;

      // both squares are at most 2^14, so their sum fits unsigned
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [PAIR_SQ_W-1:0] sq = left_sq + right_sq;
      /* verilator lint_on UNUSEDSIGNAL */

      reg         [   PAIR_W-1:0] sum_reg;
      reg         [PAIR_SQ_W-1:1] sq_reg;

      always @(posedge clk) begin
        sum_reg <= {left[7], left} + {right[7], right};
        sq_reg  <= sq[PAIR_SQ_W-1:1];
      end

      assign pair_sum[pair*PAIR_W+:PAIR_W]      = sum_reg;
      assign pair_sq[pair*PAIR_SQ_W+:PAIR_SQ_W] = {sq_reg, sum_reg[0]};
    end
  endgenerate

  // stage 2, groups of four pairs
  reg                          group_valid_reg;
  reg                          group_last_reg;
  wire [   GROUPS*GROUP_W-1:0] group_sum;
  wire [GROUPS*GROUP_SQ_W-1:0] group_sq;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      group_valid_reg <= 1'b0;
    end else begin
      group_valid_reg <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group_last_reg <= 1'b0;
    end else begin
      group_last_reg <= pair_last_reg;
    end
  end

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [    PAIR_W-1:0] sum0 = pair_sum[(4*group)*PAIR_W+:PAIR_W];
      wire [    PAIR_W-1:0] sum1 = pair_sum[(4*group+1)*PAIR_W+:PAIR_W];
      wire [    PAIR_W-1:0] sum2 = pair_sum[(4*group+2)*PAIR_W+:PAIR_W];
      wire [    PAIR_W-1:0] sum3 = pair_sum[(4*group+3)*PAIR_W+:PAIR_W];
      wire [ PAIR_SQ_W-1:0] sq0 = pair_sq[(4*group)*PAIR_SQ_W+:PAIR_SQ_W];
      wire [ PAIR_SQ_W-1:0] sq1 = pair_sq[(4*group+1)*PAIR_SQ_W+:PAIR_SQ_W];
      wire [ PAIR_SQ_W-1:0] sq2 = pair_sq[(4*group+2)*PAIR_SQ_W+:PAIR_SQ_W];
      wire [ PAIR_SQ_W-1:0] sq3 = pair_sq[(4*group+3)*PAIR_SQ_W+:PAIR_SQ_W];

      /* verilator lint_off UNUSEDSIGNAL */
      wire [GROUP_SQ_W-1:0] sq = {2'b00, sq0} + {2'b00, sq1} + {2'b00, sq2} + {2'b00, sq3};
      /* verilator lint_on UNUSEDSIGNAL */

      reg  [   GROUP_W-1:0] sum_reg;
      reg  [GROUP_SQ_W-1:1] sq_reg;

      always @(posedge clk) begin
        sum_reg <= {{2{sum0[PAIR_W-1]}}, sum0} + {{2{sum1[PAIR_W-1]}}, sum1} +
                   {{2{sum2[PAIR_W-1]}}, sum2} + {{2{sum3[PAIR_W-1]}}, sum3};
        sq_reg <= sq[GROUP_SQ_W-1:1];
      end

      assign group_sum[group*GROUP_W+:GROUP_W]      = sum_reg;
      assign group_sq[group*GROUP_SQ_W+:GROUP_SQ_W] = {sq_reg, sum_reg[0]};
    end
  endgenerate

  // stage 3, two halves of four groups
  reg                         half_valid_reg;
  reg                         half_last_reg;
  wire [   HALVES*HALF_W-1:0] half_sum;
  wire [HALVES*HALF_SQ_W-1:0] half_sq;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= group_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      half_last_reg <= 1'b0;
    end else begin
      half_last_reg <= group_last_reg;
    end
  end

  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      wire [   GROUP_W-1:0] sum0 = group_sum[(4*half)*GROUP_W+:GROUP_W];
      wire [   GROUP_W-1:0] sum1 = group_sum[(4*half+1)*GROUP_W+:GROUP_W];
      wire [   GROUP_W-1:0] sum2 = group_sum[(4*half+2)*GROUP_W+:GROUP_W];
      wire [   GROUP_W-1:0] sum3 = group_sum[(4*half+3)*GROUP_W+:GROUP_W];
      wire [GROUP_SQ_W-1:0] sq0 = group_sq[(4*half)*GROUP_SQ_W+:GROUP_SQ_W];
      wire [GROUP_SQ_W-1:0] sq1 = group_sq[(4*half+1)*GROUP_SQ_W+:GROUP_SQ_W];
      wire [GROUP_SQ_W-1:0] sq2 = group_sq[(4*half+2)*GROUP_SQ_W+:GROUP_SQ_W];
      wire [GROUP_SQ_W-1:0] sq3 = group_sq[(4*half+3)*GROUP_SQ_W+:GROUP_SQ_W];

      /* verilator lint_off UNUSEDSIGNAL */
      wire [ HALF_SQ_W-1:0] sq = {2'b00, sq0} + {2'b00, sq1} + {2'b00, sq2} + {2'b00, sq3};
      /* verilator lint_on UNUSEDSIGNAL */

      reg  [    HALF_W-1:0] sum_reg;
      reg  [ HALF_SQ_W-1:1] sq_reg;

      always @(posedge clk) begin
        sum_reg <= {{2{sum0[GROUP_W-1]}}, sum0} + {{2{sum1[GROUP_W-1]}}, sum1} +
                   {{2{sum2[GROUP_W-1]}}, sum2} + {{2{sum3[GROUP_W-1]}}, sum3};
        sq_reg <= sq[HALF_SQ_W-1:1];
      end

      assign half_sum[half*HALF_W+:HALF_W]      = sum_reg;
      assign half_sq[half*HALF_SQ_W+:HALF_SQ_W] = {sq_reg, sum_reg[0]};
    end
  endgenerate

  // stage 4, row accumulation
  wire [HALF_W-1:0] sum_low = half_sum[HALF_W-1:0];
  wire [HALF_W-1:0] sum_high = half_sum[HALF_W+:HALF_W];
  wire [HALF_SQ_W-1:0] sq_low = half_sq[HALF_SQ_W-1:0];
  wire [HALF_SQ_W-1:0] sq_high = half_sq[HALF_SQ_W+:HALF_SQ_W];

  reg [SUM_W-1:0] acc_sum_reg;
  reg [SQ_W-1:1] acc_sq_reg;
  reg row_valid_reg;
  reg [SUM_W-1:0] row_sum_reg;
  reg [SQ_W-1:1] row_sq_reg;

  wire [    SUM_W-1:0] acc_sum = acc_sum_reg +
                                 {{(SUM_W - HALF_W) {sum_low[HALF_W-1]}}, sum_low} +
                                 {{(SUM_W - HALF_W) {sum_high[HALF_W-1]}}, sum_high};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SQ_W-1:0] acc_sq = {acc_sq_reg, acc_sum_reg[0]} +
                                {{(SQ_W - HALF_SQ_W) {1'b0}}, sq_low} +
                                {{(SQ_W - HALF_SQ_W) {1'b0}}, sq_high};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_sum_reg   <= {SUM_W{1'b0}};
      acc_sq_reg    <= {(SQ_W - 1) {1'b0}};
      row_valid_reg <= 1'b0;
    end else begin
      row_valid_reg <= half_valid_reg && half_last_reg;
      if (half_valid_reg) begin
        acc_sum_reg <= half_last_reg ? {SUM_W{1'b0}} : acc_sum;
        acc_sq_reg  <= half_last_reg ? {(SQ_W - 1) {1'b0}} : acc_sq[SQ_W-1:1];
      end
    end
  end

  always @(posedge clk) begin
    row_sum_reg <= acc_sum;
    row_sq_reg  <= acc_sq[SQ_W-1:1];
  end

  // stage 5, H*S2 and S1*S1 in three parts each
  // each part reads a copy of the chunk count, which synthesis must keep
  // apart to keep the loads low
  // the count is fixed for a step, so the copies may follow it a cycle late
  (* keep *)
  reg [CHUNK_W-1:0] chunks_reg[0:2];

  always @(posedge clk) begin
    chunks_reg[0] <= row_chunks;
    chunks_reg[1] <= row_chunks;
    chunks_reg[2] <= row_chunks;
  end

  reg                 term_valid_reg;
  reg  [   SUM_W-1:0] term_sum_reg;
  reg  [        13:0] part_low_reg;
  reg  [        13:0] part_mid_reg;
  reg  [        10:0] part_high_reg;
  reg  [2*HIGH_W-2:2] high_sq_reg;
  reg  [ 2*LOW_W-1:2] low_sq_reg;
  reg  [ CROSS_W-1:0] cross_term_reg;

  // S1*S1 = high^2 * 2^18 + high*low * 2^10 + low^2, from the signed high
  // half and the unsigned low half of S1, so that no multiply is wider than
  // the parts of H*S2
  wire [   LOW_W-1:0] row_low = row_sum_reg[LOW_W-1:0];
  wire [  HIGH_W-1:0] row_high = row_sum_reg[SUM_W-1:LOW_W];

  // both squares keep bits 1 and 0 out of their registers, since bit 1 is
  // always clear and bit 0 is that of the root, which term_sum_reg holds
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HIGH_W-1:0] high_sq = $signed(row_high) * $signed(row_high);
  wire [ 2*LOW_W-1:0] low_sq = row_low * row_low;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ CROSS_W-1:0] cross_term = $signed(row_high) * $signed({1'b0, row_low});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= row_valid_reg;
    end
  end

  wire [SQ_W-1:0] row_sq = {row_sq_reg, row_sum_reg[0]};

  // H*S2 stays below 2^35, so the high part keeps eleven bits, and high^2 is
  // at most 2^16
  always @(posedge clk) begin
    term_sum_reg   <= row_sum_reg;
    part_low_reg   <= chunks_reg[0] * row_sq[8:0];
    part_mid_reg   <= chunks_reg[1] * row_sq[17:9];
    part_high_reg  <= chunks_reg[2] * row_sq[24:18];
    high_sq_reg    <= high_sq[2*HIGH_W-2:2];
    low_sq_reg     <= low_sq[2*LOW_W-1:2];
    cross_term_reg <= cross_term;
  end

  // stage 6, V = H*S2 - S1*S1, below 2^34 for int8 rows of up to 1,024
  reg var_valid_reg;
  reg [SUM_W-1:0] var_sum_reg;
  reg [VAR_W-1:2] var_reg;

  // the low and high parts of H*S2 do not overlap, and nor do the squares
  // of the two halves of S1, so each pair is a single operand of the sum
  wire [TERM_W-1:0] square_outer = {
    high_sq_reg, 1'b0, term_sum_reg[LOW_W], low_sq_reg, 1'b0, term_sum_reg[0]
  };
  wire [TERM_W-1:0] square_cross = {
    {(TERM_W - CROSS_W - LOW_W - 1) {cross_term_reg[CROSS_W-1]}},
    cross_term_reg,
    {(LOW_W + 1) {1'b0}}
  };

  // the difference is never negative and stays below 2^34, and it ends in
  // two copies of bit 0 of S1, which are left to the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] variance = {part_high_reg, 4'd0, part_low_reg, 6'd0} +
                               {{(TERM_W - 29) {1'b0}}, part_mid_reg, 15'd0} -
                               (square_outer + square_cross);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      var_valid_reg <= 1'b0;
    end else begin
      var_valid_reg <= term_valid_reg;
    end
  end

  always @(posedge clk) begin
    var_sum_reg <= term_sum_reg;
    var_reg     <= variance[VAR_W-1:2];
  end

  assign out_valid = rst_n && var_valid_reg;
  assign out_sum   = var_sum_reg;
  assign out_var   = {var_reg, var_sum_reg[0], var_sum_reg[0]};

endmodule
