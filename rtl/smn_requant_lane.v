module smn_requant_lane (
    input  wire          clk,
    input  wire [  31:0] acc,
    input  wire [  31:0] bias,
    input  wire [   7:0] residual,
    input  wire [  31:0] factor,
    input  wire [   7:0] res_scale,
    input  wire [   5:0] res_shift,
    input  wire [   5:0] shift,
    input  wire          res_enable,
    input  wire          gelu_enable,
    input  wire [2047:0] gelu_table,
    output wire [   7:0] result,
    output wire          saturated
);

  // the context inputs belong to the element at the input, and the lane
  // carries each of them to the stage that uses it

  localparam P_W = 65;
  localparam LOW_W = 34;
  localparam HIGH_W = P_W - 32;
  localparam ROUND_W = 63;
  localparam CLAMP_W = 18;
  localparam RES_PRODUCT_W = 16;
  localparam RES_W = 17;
  localparam RES_SUM_W = 19;
  localparam RES_SHIFT_MAX = 18;
  localparam RES_SHIFT_W = 5;
  localparam SUM_W = 19;

  genvar bit_index;

  // stage 1, bias add saturated to 32 bits
  // the upper half of the add is selected by the carry of the lower half,
  // to keep the carry chain short
  wire [16:0] lower_sum = {1'b0, acc[15:0]} + {1'b0, bias[15:0]};
  wire [16:0] upper_plain = {acc[31], acc[31:16]} + {bias[31], bias[31:16]};
  wire [16:0] upper_carry = {acc[31], acc[31:16]} + {bias[31], bias[31:16]} + 17'd1;
  wire [32:0] wide_sum = {lower_sum[16] ? upper_carry : upper_plain, lower_sum[15:0]};
  wire sum_high = !wide_sum[32] && wide_sum[31];
  wire sum_low = wide_sum[32] && !wide_sum[31];
  wire [31:0] sum_clamped = sum_high ? 32'h7fff_ffff : sum_low ? 32'h8000_0000 : wide_sum[31:0];

  // a saturated sum is never zero and keeps the sign of the wide sum
  // a + b is zero where a ^ b equals (a | b) << 1, a test without a carry
  // chain
  wire [32:0] acc_wide = {acc[31], acc};
  wire [32:0] bias_wide = {bias[31], bias};
  wire sum_zero = (acc_wide ^ bias_wide) == {acc_wide[31:0] | bias_wide[31:0], 1'b0};
  wire product_negative = !sum_zero && (factor != 32'd0) && (wide_sum[32] ^ factor[31]);

  // shifts past 18 round every residual product to zero, so they are clamped
  // to keep the residual adder narrow
  wire [RES_SHIFT_W-1:0] res_shift_used =
      (res_shift > RES_SHIFT_MAX) ? RES_SHIFT_MAX[RES_SHIFT_W-1:0] : res_shift[RES_SHIFT_W-1:0];

  // the products read copies of their operands, which synthesis must keep
  // apart, so a sum bit drives two products and a factor bit one
  (* keep *)
  reg [15:0] s1_sum_lo_reg[0:1];
  (* keep *)
  reg [15:0] s1_sum_hi_reg[0:1];
  (* keep *)
  reg [31:0] s1_factor_reg[0:1];
  reg s1_negative_reg;
  reg s1_sat_reg;
  reg [7:0] s1_res_reg;
  reg [7:0] s1_res_scale_reg;
  reg [RES_SHIFT_W-1:0] s1_res_shift_reg;
  reg [5:0] s1_shift_reg;
  reg s1_res_enable_reg;
  reg s1_gelu_reg;

  always @(posedge clk) begin
    s1_sum_lo_reg[0]  <= sum_clamped[15:0];
    s1_sum_lo_reg[1]  <= sum_clamped[15:0];
    s1_sum_hi_reg[0]  <= sum_clamped[31:16];
    s1_sum_hi_reg[1]  <= sum_clamped[31:16];
    s1_factor_reg[0]  <= factor;
    s1_factor_reg[1]  <= factor;
    s1_negative_reg   <= product_negative;
    s1_sat_reg        <= sum_high || sum_low;
    s1_res_reg        <= residual;
    s1_res_scale_reg  <= res_scale;
    s1_res_shift_reg  <= res_shift_used;
    s1_shift_reg      <= shift;
    s1_res_enable_reg <= res_enable;
    s1_gelu_reg       <= gelu_enable;
  end

  // stage 2, products of the sum halves and the factor bytes
  // the low half and the three low bytes are unsigned, the rest signed
  // factor copy 0 serves the low half and copy 1 the high half
  // the signed products fit 24 bits and the residual product 16, so their
  // registers hold no second copy of the sign
  wire signed [16:0] lh_sum = {1'b0, s1_sum_lo_reg[1]};
  wire signed [15:0] hl_sum = s1_sum_hi_reg[0];
  wire signed [15:0] hh_sum = s1_sum_hi_reg[1];
  wire signed [7:0] lh_byte3 = s1_factor_reg[0][31:24];
  wire signed [8:0] hl_byte0 = {1'b0, s1_factor_reg[1][7:0]};
  wire signed [8:0] hl_byte1 = {1'b0, s1_factor_reg[1][15:8]};
  wire signed [8:0] hh_byte2 = {1'b0, s1_factor_reg[1][23:16]};
  wire signed [7:0] hh_byte3 = s1_factor_reg[1][31:24];
  wire signed [7:0] res_value = s1_res_reg;
  wire signed [8:0] res_factor = {1'b0, s1_res_scale_reg};

  reg [23:0] s2_ll0_reg;
  reg [23:0] s2_ll1_reg;
  reg [23:0] s2_lh0_reg;
  reg signed [23:0] s2_lh1_reg;
  reg signed [23:0] s2_hl0_reg;
  reg signed [23:0] s2_hl1_reg;
  reg signed [23:0] s2_hh0_reg;
  reg signed [23:0] s2_hh1_reg;
  reg signed [RES_PRODUCT_W-1:0] s2_res_reg;
  reg s2_negative_reg;
  reg s2_sat_reg;
  reg [RES_SHIFT_W-1:0] s2_res_shift_reg;
  reg [5:0] s2_shift_reg;
  reg s2_res_enable_reg;
  reg s2_gelu_reg;

  always @(posedge clk) begin
    s2_ll0_reg        <= s1_sum_lo_reg[0] * s1_factor_reg[0][7:0];
    s2_ll1_reg        <= s1_sum_lo_reg[0] * s1_factor_reg[0][15:8];
    s2_lh0_reg        <= s1_sum_lo_reg[1] * s1_factor_reg[0][23:16];
    s2_lh1_reg        <= lh_sum * lh_byte3;
    s2_hl0_reg        <= hl_sum * hl_byte0;
    s2_hl1_reg        <= hl_sum * hl_byte1;
    s2_hh0_reg        <= hh_sum * hh_byte2;
    s2_hh1_reg        <= hh_sum * hh_byte3;
    s2_res_reg        <= res_value * res_factor;
    s2_negative_reg   <= s1_negative_reg;
    s2_sat_reg        <= s1_sat_reg;
    s2_res_shift_reg  <= s1_res_shift_reg;
    s2_shift_reg      <= s1_shift_reg;
    s2_res_enable_reg <= s1_res_enable_reg;
    s2_gelu_reg       <= s1_gelu_reg;
  end

  // stage 3, 16 x 16 products from byte pairs, rounding offsets
  // the offset for half away from zero is 2^(shift-1), less one for a
  // negative value, so its bit i is set where i+1 equals the shift or, for a
  // negative value, lies below it
  wire [RES_SUM_W-1:0] res_offset;
  wire [  ROUND_W-1:0] round_offset;

  generate
    for (bit_index = 0; bit_index < RES_SUM_W; bit_index = bit_index + 1) begin : g_res_round
      localparam [5:0] POSITION = bit_index + 1;

      assign res_offset[bit_index] = s2_res_reg[RES_PRODUCT_W-1] ?
          (POSITION < {1'b0, s2_res_shift_reg}) : (POSITION == {1'b0, s2_res_shift_reg});
    end

    for (bit_index = 0; bit_index < ROUND_W; bit_index = bit_index + 1) begin : g_round
      localparam [6:0] POSITION = bit_index + 1;

      assign round_offset[bit_index] = s2_negative_reg ? (POSITION < {1'b0, s2_shift_reg}) :
                                                         (POSITION == {1'b0, s2_shift_reg});
    end
  endgenerate

  wire signed [RES_SUM_W-1:0] res_wide = {
    {(RES_SUM_W - RES_PRODUCT_W) {s2_res_reg[RES_PRODUCT_W-1]}}, s2_res_reg
  };

  reg [31:0] s3_ll_reg;
  reg signed [32:0] s3_lh_reg;
  reg signed [32:0] s3_hl_reg;
  reg signed [31:0] s3_hh_reg;
  reg signed [RES_SUM_W-1:0] s3_res_reg;
  reg [ROUND_W-1:0] s3_offset_reg;
  reg s3_sat_reg;
  reg [RES_SHIFT_W-1:0] s3_res_shift_reg;
  reg [5:0] s3_shift_reg;
  reg s3_res_enable_reg;
  reg s3_gelu_reg;

  always @(posedge clk) begin
    s3_ll_reg         <= {8'd0, s2_ll0_reg} + {s2_ll1_reg, 8'd0};
    s3_lh_reg         <= {9'd0, s2_lh0_reg} + {s2_lh1_reg[23], s2_lh1_reg, 8'd0};
    s3_hl_reg         <= {{9{s2_hl0_reg[23]}}, s2_hl0_reg} + {s2_hl1_reg[23], s2_hl1_reg, 8'd0};
    s3_hh_reg         <= {{8{s2_hh0_reg[23]}}, s2_hh0_reg} + {s2_hh1_reg, 8'd0};
    s3_res_reg        <= res_wide + $signed(res_offset);
    s3_offset_reg     <= round_offset;
    s3_sat_reg        <= s2_sat_reg;
    s3_res_shift_reg  <= s2_res_shift_reg;
    s3_shift_reg      <= s2_shift_reg;
    s3_res_enable_reg <= s2_res_enable_reg;
    s3_gelu_reg       <= s2_gelu_reg;
  end

  // stage 4, middle products, rounding offset into the outer products,
  // residual shift

  // the top two bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RES_SUM_W-1:0] res_rounded = s3_res_reg >>> s3_res_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [32:0] s4_low_reg;
  // the middle sum in halves, whose carry joins the high half in stage 5
  reg [16:0] s4_mid_low_reg;
  reg signed [17:0] s4_mid_high_reg;
  reg [HIGH_W-1:0] s4_high_reg;
  reg signed [RES_W-1:0] s4_res_reg;
  reg s4_sat_reg;
  reg [5:0] s4_shift_reg;
  reg s4_res_enable_reg;
  reg s4_gelu_reg;

  always @(posedge clk) begin
    s4_low_reg        <= {1'b0, s3_ll_reg} + {1'b0, s3_offset_reg[31:0]};
    s4_mid_low_reg    <= {1'b0, s3_lh_reg[15:0]} + {1'b0, s3_hl_reg[15:0]};
    s4_mid_high_reg   <= {s3_lh_reg[32], s3_lh_reg[32:16]} + {s3_hl_reg[32], s3_hl_reg[32:16]};
    s4_high_reg       <= {s3_hh_reg[31], s3_hh_reg} + {2'b00, s3_offset_reg[ROUND_W-1:32]};
    s4_res_reg        <= res_rounded[RES_W-1:0];
    s4_sat_reg        <= s3_sat_reg;
    s4_shift_reg      <= s3_shift_reg;
    s4_res_enable_reg <= s3_res_enable_reg;
    s4_gelu_reg       <= s3_gelu_reg;
  end

  // stage 5, middle products into the two halves
  wire [HIGH_W-1:0] mid_high = {{(HIGH_W - 18) {s4_mid_high_reg[17]}}, s4_mid_high_reg};

  reg [LOW_W-1:0] s5_low_reg;
  reg [HIGH_W-1:0] s5_high_reg;
  reg signed [RES_W-1:0] s5_res_reg;
  reg s5_sat_reg;
  reg [5:0] s5_shift_reg;
  reg s5_res_enable_reg;
  reg s5_gelu_reg;

  always @(posedge clk) begin
    s5_low_reg        <= {1'b0, s4_low_reg} + {2'b00, s4_mid_low_reg[15:0], 16'd0};
    s5_high_reg       <= s4_high_reg + mid_high + {{(HIGH_W - 1) {1'b0}}, s4_mid_low_reg[16]};
    s5_res_reg        <= s4_res_reg;
    s5_sat_reg        <= s4_sat_reg;
    s5_shift_reg      <= s4_shift_reg;
    s5_res_enable_reg <= s4_res_enable_reg;
    s5_gelu_reg       <= s4_gelu_reg;
  end

  // stage 6, carry of the low half into the high half
  reg [P_W-1:0] s6_biased_reg;
  reg signed [RES_W-1:0] s6_res_reg;
  reg s6_sat_reg;
  reg [5:0] s6_shift_reg;
  reg s6_res_enable_reg;
  reg s6_gelu_reg;

  wire [HIGH_W-1:0] biased_high = s5_high_reg + {{(HIGH_W - 2) {1'b0}}, s5_low_reg[LOW_W-1:32]};

  always @(posedge clk) begin
    s6_biased_reg     <= {biased_high, s5_low_reg[31:0]};
    s6_res_reg        <= s5_res_reg;
    s6_sat_reg        <= s5_sat_reg;
    s6_shift_reg      <= s5_shift_reg;
    s6_res_enable_reg <= s5_res_enable_reg;
    s6_gelu_reg       <= s5_gelu_reg;
  end

  // stage 7, shift clamped to 18 bits
  // the clamp keeps the result and its saturation flag exact because the
  // residual term is below 2^15 in magnitude
  wire signed [P_W-1:0] shifted = $signed(s6_biased_reg) >>> s6_shift_reg;
  wire fits = (shifted[P_W-1:CLAMP_W-1] == {(P_W - CLAMP_W + 1) {1'b0}}) ||
              (shifted[P_W-1:CLAMP_W-1] == {(P_W - CLAMP_W + 1) {1'b1}});
  wire [CLAMP_W-1:0] clamp_limit = shifted[P_W-1] ? {1'b1, {(CLAMP_W - 1) {1'b0}}} :
                                                    {1'b0, {(CLAMP_W - 1) {1'b1}}};

  reg signed [CLAMP_W-1:0] s7_value_reg;
  reg signed [RES_W-1:0] s7_res_reg;
  reg s7_sat_reg;
  reg s7_res_enable_reg;
  reg s7_gelu_reg;

  always @(posedge clk) begin
    s7_value_reg      <= fits ? shifted[CLAMP_W-1:0] : clamp_limit;
    s7_res_reg        <= s6_res_reg;
    s7_sat_reg        <= s6_sat_reg;
    s7_res_enable_reg <= s6_res_enable_reg;
    s7_gelu_reg       <= s6_gelu_reg;
  end

  // stage 8, residual add saturated to 8 bits
  wire signed [SUM_W-1:0] res_term = s7_res_enable_reg ?
                                     {{(SUM_W - RES_W) {s7_res_reg[RES_W-1]}}, s7_res_reg} : {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] total = {{(SUM_W - CLAMP_W) {s7_value_reg[CLAMP_W-1]}}, s7_value_reg} + res_term;
  wire total_fits = (total[SUM_W-1:7] == {(SUM_W - 7) {1'b0}}) ||
                    (total[SUM_W-1:7] == {(SUM_W - 7) {1'b1}});

  reg [7:0] s8_value_reg;
  reg s8_sat_reg;
  reg s8_gelu_reg;

  always @(posedge clk) begin
    s8_value_reg <= total_fits ? total[7:0] : (total[SUM_W-1] ? 8'h80 : 8'h7f);
    s8_sat_reg   <= s7_sat_reg || !total_fits;
    s8_gelu_reg  <= s7_gelu_reg;
  end

  // stage 9, gelu table
  reg [7:0] s9_value_reg;

  always @(posedge clk) begin
    s9_value_reg <= s8_gelu_reg ? gelu_table[s8_value_reg*8+:8] : s8_value_reg;
  end

  assign result    = s9_value_reg;
  assign saturated = s8_sat_reg;

endmodule
