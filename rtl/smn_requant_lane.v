module smn_requant_lane (
    input  wire          clk,
    input  wire [  31:0] acc,
    input  wire [  31:0] bias,
    input  wire [   7:0] residual,
    input  wire [  31:0] factor,
    input  wire [   7:0] res_scale,
    input  wire [   5:0] res_shift,
    input  wire [   5:0] round_shift,
    input  wire [   5:0] shift,
    input  wire          res_enable,
    input  wire          gelu_enable,
    input  wire [2047:0] gelu_table,
    output wire [   7:0] result,
    output wire          saturated
);

  // the context inputs belong to the elements in different stages (factor and
  // res_scale to stage 1, res_shift to 2, round_shift to 4, shift to 5,
  // res_enable to 6 and gelu_enable to 7)

  localparam P_W = 65;
  localparam CLAMP_W = 18;
  localparam RES_W = 17;
  localparam RES_SUM_W = 19;
  localparam RES_SHIFT_MAX = 18;
  localparam SUM_W = 19;

  // stage 1, bias add saturated to 32 bits
  wire [32:0] wide_sum = {acc[31], acc} + {bias[31], bias};
  wire        sum_high = !wide_sum[32] && wide_sum[31];
  wire        sum_low = wide_sum[32] && !wide_sum[31];

  reg  [31:0] s1_sum_reg;
  reg         s1_sat_reg;
  reg  [ 7:0] s1_res_reg;

  always @(posedge clk) begin
    s1_sum_reg <= sum_high ? 32'h7fff_ffff : sum_low ? 32'h8000_0000 : wide_sum[31:0];
    s1_sat_reg <= sum_high || sum_low;
    s1_res_reg <= residual;
  end

  // stage 2, partial products
  wire signed [     16:0] sum_lo = {1'b0, s1_sum_reg[15:0]};
  wire signed [     15:0] sum_hi = s1_sum_reg[31:16];
  wire signed [     16:0] factor_lo = {1'b0, factor[15:0]};
  wire signed [     15:0] factor_hi = factor[31:16];
  wire signed [      7:0] res_value = s1_res_reg;
  wire signed [      8:0] res_factor = {1'b0, res_scale};

  reg         [     31:0] s2_ll_reg;
  reg signed  [     32:0] s2_lh_reg;
  reg signed  [     32:0] s2_hl_reg;
  reg signed  [     31:0] s2_hh_reg;
  reg signed  [RES_W-1:0] s2_res_reg;
  reg                     s2_sat_reg;

  always @(posedge clk) begin
    s2_ll_reg  <= s1_sum_reg[15:0] * factor[15:0];
    s2_lh_reg  <= sum_lo * factor_hi;
    s2_hl_reg  <= sum_hi * factor_lo;
    s2_hh_reg  <= sum_hi * factor_hi;
    s2_res_reg <= res_value * res_factor;
    s2_sat_reg <= s1_sat_reg;
  end

  // stage 3, middle products and residual rounding
  // shifts past 18 round every residual product to zero, so they are clamped
  // to keep the adder narrow
  wire [5:0] res_shift_used = (res_shift > RES_SHIFT_MAX) ? RES_SHIFT_MAX[5:0] : res_shift;
  wire signed [RES_SUM_W-1:0] res_wide = {{(RES_SUM_W - RES_W) {s2_res_reg[RES_W-1]}}, s2_res_reg};
  wire [RES_SUM_W-1:0] res_half = (res_shift_used == 6'd0) ? {RES_SUM_W{1'b0}} :
                                  {{(RES_SUM_W - 1) {1'b0}}, 1'b1} << (res_shift_used - 1'b1);
  wire [RES_SUM_W-1:0] res_bias = (s2_res_reg[RES_W-1] && (res_shift_used != 6'd0)) ?
                                  res_half - 1'b1 : res_half;
  wire signed [RES_SUM_W-1:0] res_biased = res_wide + $signed(res_bias);
  // the top two bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RES_SUM_W-1:0] res_rounded = res_biased >>> res_shift_used;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [31:0] s3_ll_reg;
  reg signed [33:0] s3_mid_reg;
  reg signed [31:0] s3_hh_reg;
  reg signed [RES_W-1:0] s3_res_reg;
  reg s3_sat_reg;

  always @(posedge clk) begin
    s3_ll_reg  <= s2_ll_reg;
    s3_mid_reg <= {s2_lh_reg[32], s2_lh_reg} + {s2_hl_reg[32], s2_hl_reg};
    s3_hh_reg  <= s2_hh_reg;
    s3_res_reg <= res_rounded[RES_W-1:0];
    s3_sat_reg <= s2_sat_reg;
  end

  // stage 4, full product
  wire       [  P_W-1:0] hh_term = {s3_hh_reg[31], s3_hh_reg, 32'd0};
  wire       [  P_W-1:0] mid_term = {{(P_W - 50) {s3_mid_reg[33]}}, s3_mid_reg, 16'd0};
  wire       [  P_W-1:0] ll_term = {{(P_W - 32) {1'b0}}, s3_ll_reg};

  reg        [  P_W-1:0] s4_product_reg;
  reg signed [RES_W-1:0] s4_res_reg;
  reg                    s4_sat_reg;

  always @(posedge clk) begin
    s4_product_reg <= hh_term + mid_term + ll_term;
    s4_res_reg     <= s3_res_reg;
    s4_sat_reg     <= s3_sat_reg;
  end

  // stage 5, rounding offset for half away from zero
  wire [P_W-1:0] round_half = (round_shift == 6'd0) ? {P_W{1'b0}} :
                              {{(P_W - 1) {1'b0}}, 1'b1} << (round_shift - 1'b1);
  wire [P_W-1:0] round_bias = (s4_product_reg[P_W-1] && (round_shift != 6'd0)) ?
                              round_half - 1'b1 : round_half;

  reg [P_W-1:0] s5_biased_reg;
  reg signed [RES_W-1:0] s5_res_reg;
  reg s5_sat_reg;

  always @(posedge clk) begin
    s5_biased_reg <= s4_product_reg + round_bias;
    s5_res_reg    <= s4_res_reg;
    s5_sat_reg    <= s4_sat_reg;
  end

  // stage 6, shift clamped to 18 bits
  // the clamp keeps the result and its saturation flag exact because the
  // residual term is below 2^15 in magnitude
  wire signed [P_W-1:0] shifted = $signed(s5_biased_reg) >>> shift;
  wire                  fits = (shifted[P_W-1:CLAMP_W-1] == {(P_W - CLAMP_W + 1) {1'b0}}) ||
                               (shifted[P_W-1:CLAMP_W-1] == {(P_W - CLAMP_W + 1) {1'b1}});
  wire [CLAMP_W-1:0]    clamp_limit = shifted[P_W-1] ? {1'b1, {(CLAMP_W - 1) {1'b0}}} :
                                                       {1'b0, {(CLAMP_W - 1) {1'b1}}};

  reg signed [CLAMP_W-1:0] s6_value_reg;
  reg signed [RES_W-1:0] s6_res_reg;
  reg s6_sat_reg;

  always @(posedge clk) begin
    s6_value_reg <= fits ? shifted[CLAMP_W-1:0] : clamp_limit;
    s6_res_reg   <= s5_res_reg;
    s6_sat_reg   <= s5_sat_reg;
  end

  // stage 7, residual add saturated to 8 bits
  wire signed [SUM_W-1:0] res_term = res_enable ? {{(SUM_W - RES_W) {s6_res_reg[RES_W-1]}}, s6_res_reg} :
                                                  {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] total = {{(SUM_W - CLAMP_W) {s6_value_reg[CLAMP_W-1]}}, s6_value_reg} + res_term;
  wire                    total_fits = (total[SUM_W-1:7] == {(SUM_W - 7) {1'b0}}) ||
                                       (total[SUM_W-1:7] == {(SUM_W - 7) {1'b1}});

  reg [7:0] s7_value_reg;
  reg s7_sat_reg;

  always @(posedge clk) begin
    s7_value_reg <= total_fits ? total[7:0] : (total[SUM_W-1] ? 8'h80 : 8'h7f);
    s7_sat_reg   <= s6_sat_reg || !total_fits;
  end

  // stage 8, gelu table
  reg [7:0] s8_value_reg;

  always @(posedge clk) begin
    s8_value_reg <= gelu_enable ? gelu_table[s7_value_reg*8+:8] : s7_value_reg;
  end

  assign result    = s8_value_reg;
  assign saturated = s7_sat_reg;

endmodule
