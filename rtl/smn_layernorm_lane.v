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
    input  wire [                5:0] centre_low,
    input  wire [ `SMN_LN_ROOT_W-2:0] root,
    input  wire [      PRODUCT_W-1:0] round_down,
    input  wire [      PRODUCT_W-1:0] round_half,
    input  wire [`SMN_LN_SHIFT_W-1:0] shift,
    output wire [                7:0] result
);

  // inputs belong to elements in different stages: x, row_sum and
  // row_chunks to stage 1, gamma, root and centre_low to 2, round_down and
  // round_half to 5, shift to 7 and beta to 8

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
  // r stays below 2^31, so its top bit is left out
  localparam ROOT_W = `SMN_LN_ROOT_W - 1;
  localparam BYTE_HIGH_W = HIGH_W + 8;
  localparam LOW_PART_W = 23;
  localparam HIGH_PART_W = PRODUCT_W - LOW_PART_W;

  // stage 1, H*x - S1
  // the low six bits are those of -S1 in every lane, so they come in as
  // centre_low from one register outside
  wire signed [   CHUNK_W:0] chunks_signed = {1'b0, row_chunks};
  wire signed [SCALED_W-1:0] scaled = $signed(x) * chunks_signed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CENTRE_W-1:0] centre = {scaled, 6'd0} - {row_sum[SUM_W-1], row_sum};
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [CENTRE_W-1:6] centre_reg;

  always @(posedge clk) begin
    centre_reg <= centre[CENTRE_W-1:6];
  end

  // stage 2, times gamma
  // the products of stage 3 read copies of weighted and of r, which synthesis
  // must keep apart, so a bit of weighted drives one product and a bit of r
  // two
  wire signed [  CENTRE_W-1:0] centred = {centre_reg, centre_low};
  wire signed [WEIGHTED_W-1:0] weighted = centred * $signed(gamma);

  (* keep *)
  reg         [WEIGHTED_W-1:0] weighted_reg                        [0:3];
  (* keep *)
  reg         [    ROOT_W-1:0] root_reg;

  always @(posedge clk) begin
    weighted_reg[0] <= weighted;
    weighted_reg[1] <= weighted;
    weighted_reg[2] <= weighted;
    weighted_reg[3] <= weighted;
    root_reg        <= root;
  end

  // stage 3, products of the parts of weighted and the bytes of r
  // copy k serves byte k of r. for bytes 0 to 2 the low half of weighted is
  // multiplied a byte at a time (low0 and low1), because the carry chain of
  // a 16 x 8 product took the whole cycle
  wire signed [     HIGH_W-1:0] high_copy0 = weighted_reg[0][WEIGHTED_W-1:16];
  wire signed [     HIGH_W-1:0] high_copy1 = weighted_reg[1][WEIGHTED_W-1:16];
  wire signed [     HIGH_W-1:0] high_copy2 = weighted_reg[2][WEIGHTED_W-1:16];
  wire signed [            8:0] root_byte0 = {1'b0, root_reg[7:0]};
  wire signed [            8:0] root_byte1 = {1'b0, root_reg[15:8]};
  wire signed [            8:0] root_byte2 = {1'b0, root_reg[23:16]};

  reg         [           15:0] low0_byte0_reg;
  reg         [           15:0] low1_byte0_reg;
  reg         [           15:0] low0_byte1_reg;
  reg         [           15:0] low1_byte1_reg;
  reg         [           15:0] low0_byte2_reg;
  reg         [           15:0] low1_byte2_reg;
  reg         [           21:0] low_byte3_reg;
  reg signed  [BYTE_HIGH_W-1:0] high_byte0_reg;
  reg signed  [BYTE_HIGH_W-1:0] high_byte1_reg;
  reg         [           13:0] high_byte2_reg;
  reg         [            5:0] high_byte3_reg;

  reg         [            1:0] negative_reg;

  always @(posedge clk) begin
    negative_reg <= {
      negative_reg[0], weighted_reg[0][WEIGHTED_W-1] && (root_reg != {ROOT_W{1'b0}})
    };
    low0_byte0_reg <= weighted_reg[0][7:0] * root_reg[7:0];
    low1_byte0_reg <= weighted_reg[0][15:8] * root_reg[7:0];
    low0_byte1_reg <= weighted_reg[1][7:0] * root_reg[15:8];
    low1_byte1_reg <= weighted_reg[1][15:8] * root_reg[15:8];
    low0_byte2_reg <= weighted_reg[2][7:0] * root_reg[23:16];
    low1_byte2_reg <= weighted_reg[2][15:8] * root_reg[23:16];
    low_byte3_reg <= weighted_reg[3][15:0] * root_reg[ROOT_W-1:24];
    high_byte0_reg <= high_copy0 * root_byte0;
    high_byte1_reg <= high_copy1 * root_byte1;
    high_byte2_reg <= high_copy2 * root_byte2;
    high_byte3_reg <= weighted_reg[3][21:16] * root_reg[29:24];
  end

  // stage 4, bytes joined into the low, middle and top terms
  wire [MID_W-1:0] high_low = {{(MID_W - BYTE_HIGH_W) {high_byte0_reg[BYTE_HIGH_W-1]}},
                               high_byte0_reg} +
                              {{(MID_W - BYTE_HIGH_W - 8) {high_byte1_reg[BYTE_HIGH_W-1]}},
                               high_byte1_reg, 8'd0};

  reg [MID_W-1:0] mid_reg;
  reg [31:0] low_reg;
  reg [TOP_W-1:0] top_reg;

  always @(posedge clk) begin
    low_reg <= {16'd0, low0_byte0_reg} + {8'd0, low1_byte0_reg, 8'd0} +
               {8'd0, low0_byte1_reg, 8'd0} + {low1_byte1_reg, 16'd0};
    mid_reg <= {{(MID_W - 16) {1'b0}}, low0_byte2_reg} +
               {{(MID_W - 24) {1'b0}}, low1_byte2_reg, 8'd0} + {low_byte3_reg, 8'd0} + high_low;
    top_reg <= high_byte2_reg + {high_byte3_reg, 8'd0};
  end

  // stage 5, low part of the product and rounding offset
  // the offset for half away from zero is 2^(s-1), less one for a negative
  // product, and the product stays within 2^43, so its sign is that of
  // weighted unless r is zero
  wire [PRODUCT_W-1:0] round_offset = negative_reg[1] ? round_down : round_half;
  wire [LOW_PART_W+1:0] low_part = {2'd0, low_reg[LOW_PART_W-1:0]} +
                                   {2'd0, mid_reg[LOW_PART_W-17:0], 16'd0} +
                                   {2'd0, round_offset[LOW_PART_W-1:0]};

  reg [LOW_PART_W-1:0] low_part_reg;
  reg [1:0] low_carry_reg;
  reg [TOP_W-1:0] top_part_reg;
  reg [HIGH_PART_W-1:0] mid_part_reg;
  reg [31-LOW_PART_W:0] low_rest_reg;
  reg [HIGH_PART_W-1:0] offset_part_reg;

  always @(posedge clk) begin
    low_part_reg    <= low_part[LOW_PART_W-1:0];
    low_carry_reg   <= low_part[LOW_PART_W+1:LOW_PART_W];
    top_part_reg    <= top_reg;
    mid_part_reg    <= mid_reg[MID_W-1:LOW_PART_W-16];
    low_rest_reg    <= low_reg[31:LOW_PART_W];
    offset_part_reg <= round_offset[PRODUCT_W-1:LOW_PART_W];
  end

  // stage 6, high part
  wire [HIGH_PART_W-1:0] high_part = {top_part_reg, {(32 - LOW_PART_W) {1'b0}}} + mid_part_reg +
                                     {{(HIGH_PART_W - 32 + LOW_PART_W) {1'b0}}, low_rest_reg} +
                                     offset_part_reg +
                                     {{(HIGH_PART_W - 2) {1'b0}}, low_carry_reg};

  reg [PRODUCT_W-1:0] biased_reg;

  always @(posedge clk) begin
    biased_reg <= {high_part, low_part_reg};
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
