`include "smn_defs.vh"

module smn_layernorm_lane #(
    parameter PRODUCT_W = 46
) (
    input  wire                       clk,
    input  wire [                7:0] x,
    input  wire [                7:0] gamma,
    input  wire [                7:0] beta,
    input  wire [`SMN_LN_CHUNK_W-1:0] row_chunks,
    input  wire [  `SMN_LN_SUM_W-1:0] row_sum,
    input  wire [ `SMN_LN_ROOT_W-1:0] root,
    input  wire [      PRODUCT_W-1:0] round_down,
    input  wire                       round_inc,
    input  wire [`SMN_LN_SHIFT_W-1:0] shift,
    output wire [                7:0] result
);

  // inputs belong to elements in different stages: x, row_sum and
  // row_chunks to stage 1, gamma to 2, root to 3, round_down and round_inc to
  // 6, shift to 7 and beta to 8

  localparam SUM_W = `SMN_LN_SUM_W;
  localparam CHUNK_W = `SMN_LN_CHUNK_W;

  // |H*x - S1| <= 255 * (H - 1) and the product is below 2^25 in magnitude
  localparam CENTRE_W = SUM_W + 1;
  localparam SCALED_W = CHUNK_W + 8;
  localparam WEIGHTED_W = CENTRE_W + 7;
  localparam HIGH_W = WEIGHTED_W - 16;

  // z * gamma stays within 2^43 because |H*x - S1| <= sqrt(H*V) and
  // r <= 2^31 / sqrt(V), so every partial product is kept modulo 2^46
  localparam MID_W = PRODUCT_W - 16;
  localparam TOP_W = PRODUCT_W - 32;
  localparam VALUE_W = 10;
  localparam OUT_W = VALUE_W + 1;

  // stage 1, H*x - S1
  wire signed [   CHUNK_W:0] chunks_signed = {1'b0, row_chunks};
  wire signed [SCALED_W-1:0] scaled = $signed(x) * chunks_signed;
  wire signed [CENTRE_W-1:0] centre = {scaled, 6'd0} - {row_sum[SUM_W-1], row_sum};

  reg signed  [CENTRE_W-1:0] centre_reg;

  always @(posedge clk) begin
    centre_reg <= centre;
  end

  // stage 2, times gamma
  wire signed [WEIGHTED_W-1:0] weighted = centre_reg * $signed(gamma);

  reg signed  [WEIGHTED_W-1:0] weighted_reg;

  always @(posedge clk) begin
    weighted_reg <= weighted;
  end

  // stage 3, partial products with r
  wire [15:0] weighted_low = weighted_reg[15:0];
  wire signed [HIGH_W-1:0] weighted_high = weighted_reg[WEIGHTED_W-1:16];
  wire signed [16:0] root_low = {1'b0, root[15:0]};

  wire [31:0] low_low = weighted_low * root[15:0];
  wire [MID_W-1:0] low_high = weighted_low * root[31:16];
  wire signed [MID_W-1:0] high_low = weighted_high * root_low;
  wire        [   TOP_W-1:0] high_high = {{(TOP_W - HIGH_W) {weighted_high[HIGH_W-1]}}, weighted_high} *
                                         root[TOP_W+15:16];

  reg [31:0] low_low_reg;
  reg [MID_W-1:0] low_high_reg;
  reg [MID_W-1:0] high_low_reg;
  reg [TOP_W-1:0] high_high_reg;

  always @(posedge clk) begin
    low_low_reg   <= low_low;
    low_high_reg  <= low_high;
    high_low_reg  <= high_low;
    high_high_reg <= high_high;
  end

  // stage 4, middle terms
  reg [MID_W-1:0] mid_reg;
  reg [     31:0] low_reg;
  reg [TOP_W-1:0] top_reg;

  always @(posedge clk) begin
    mid_reg <= low_high_reg + high_low_reg;
    low_reg <= low_low_reg;
    top_reg <= high_high_reg;
  end

  // stage 5, full product
  reg [PRODUCT_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {top_reg, 32'd0} + {mid_reg, 16'd0} + {{(PRODUCT_W - 32) {1'b0}}, low_reg};
  end

  // stage 6, half away from zero
  // a positive product takes 2^(s-1) as (2^(s-1) - 1) plus a carry, which
  // keeps the sign off the adder's operand
  reg [PRODUCT_W-1:0] biased_reg;

  always @(posedge clk) begin
    biased_reg <= product_reg + round_down +
                  {{(PRODUCT_W - 1) {1'b0}}, round_inc && !product_reg[PRODUCT_W-1]};
  end

  // stage 7, shift and clamp to ten bits, which saturate alike after beta
  wire signed [PRODUCT_W-1:0] shifted = $signed(biased_reg) >>> shift;
  wire fits = (shifted[PRODUCT_W-1:VALUE_W-1] == {(PRODUCT_W - VALUE_W + 1) {1'b0}}) ||
              (shifted[PRODUCT_W-1:VALUE_W-1] == {(PRODUCT_W - VALUE_W + 1) {1'b1}});

  reg [VALUE_W-1:0] value_reg;

  always @(posedge clk) begin
    if (fits) begin
      value_reg <= shifted[VALUE_W-1:0];
    end else begin
      value_reg <= {shifted[PRODUCT_W-1], {(VALUE_W - 1) {!shifted[PRODUCT_W-1]}}};
    end
  end

  // stage 8, beta and saturation
  wire signed [OUT_W-1:0] total = {value_reg[VALUE_W-1], value_reg} +
                                  {{(OUT_W - 8) {beta[7]}}, beta};
  wire high = !total[OUT_W-1] && (total[OUT_W-2:7] != {(OUT_W - 8) {1'b0}});
  wire low = total[OUT_W-1] && (total[OUT_W-2:7] != {(OUT_W - 8) {1'b1}});

  reg [7:0] result_reg;

  always @(posedge clk) begin
    if (high) begin
      result_reg <= 8'h7f;
    end else if (low) begin
      result_reg <= 8'h80;
    end else begin
      result_reg <= total[7:0];
    end
  end

  assign result = result_reg;

endmodule
