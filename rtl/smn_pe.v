module smn_pe #(
    parameter PE_MULTS = 32
) (
    input  wire                  clk,
    input  wire [PE_MULTS*8-1:0] act,
    input  wire                  act_signed,
    input  wire                  operand_wide,
    input  wire                  tree_wide,
    input  wire                  load,
    input  wire [PE_MULTS*4-1:0] shadow,
    output wire [          31:0] result
);

  localparam HALF = PE_MULTS / 2;
  localparam GROUP = 4;
  localparam GROUPS = HALF / GROUP;
  localparam PRODUCT_W = 13;
  // a high multiplier always takes a signed weight, so its product fits 12 bits
  localparam HIGH_W = PRODUCT_W - 1;
  localparam LOW_GROUP_W = PRODUCT_W + 2;
  localparam HIGH_GROUP_W = HIGH_W + 2;
  localparam TREE_A_W = LOW_GROUP_W + $clog2(GROUPS);
  localparam TREE_B_W = HIGH_GROUP_W + $clog2(GROUPS);
  localparam NIBBLE_SHIFT = 4;
  localparam RESULT_W = TREE_B_W + NIBBLE_SHIFT + 1;
  localparam SUM_W = 32;

  reg         [         PE_MULTS*4-1:0] weight_reg;

  // products and adder trees
  reg         [     HALF*PRODUCT_W-1:0] low_product_reg;
  reg         [        HALF*HIGH_W-1:0] high_product_reg;
  reg         [ GROUPS*LOW_GROUP_W-1:0] low_group_reg;
  reg         [GROUPS*HIGH_GROUP_W-1:0] high_group_reg;
  reg signed  [           TREE_A_W-1:0] tree_a_reg;
  reg signed  [           TREE_B_W-1:0] tree_b_reg;
  reg signed  [           RESULT_W-1:0] result_reg;

  // the top bit of a high product only repeats its sign
  // verilator lint_off UNUSEDSIGNAL
  wire        [ PE_MULTS*PRODUCT_W-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  reg         [ GROUPS*LOW_GROUP_W-1:0] low_group_next;
  reg         [GROUPS*HIGH_GROUP_W-1:0] high_group_next;
  reg signed  [           TREE_A_W-1:0] tree_a_next;
  reg signed  [           TREE_B_W-1:0] tree_b_next;
  wire signed [           RESULT_W-1:0] tree_a_wide;
  wire signed [           RESULT_W-1:0] tree_b_wide;
  integer                               mult;
  integer                               group_index;
  integer                               term;

  // the stationary tile moves in with the first row that uses it
  always @(posedge clk) begin
    if (load) begin
      weight_reg <= shadow;
    end
  end

  // multipliers
  genvar m;
  generate
    for (m = 0; m < PE_MULTS; m = m + 1) begin : g_mult
      smn_bim_mult u_mult (
          .a       (act[m*8+:8]),
          .a_signed(act_signed),
          .w       (weight_reg[m*4+:4]),
          .w_signed(m >= HALF || !operand_wide),
          .product (product[m*PRODUCT_W+:PRODUCT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (mult = 0; mult < HALF; mult = mult + 1) begin
      low_product_reg[mult*PRODUCT_W+:PRODUCT_W] <= product[mult*PRODUCT_W+:PRODUCT_W];
      high_product_reg[mult*HIGH_W+:HIGH_W] <= product[(HALF+mult)*PRODUCT_W+:HIGH_W];
    end
  end

  // first tree level, groups of four products
  always @(*) begin
    low_group_next  = {(GROUPS * LOW_GROUP_W) {1'b0}};
    high_group_next = {(GROUPS * HIGH_GROUP_W) {1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      for (term = 0; term < GROUP; term = term + 1) begin
        low_group_next[group_index*LOW_GROUP_W+:LOW_GROUP_W] =
            low_group_next[group_index*LOW_GROUP_W+:LOW_GROUP_W]
            + {{(LOW_GROUP_W - PRODUCT_W) {low_product_reg[(group_index*GROUP+term)*PRODUCT_W+PRODUCT_W-1]}},
               low_product_reg[(group_index*GROUP+term)*PRODUCT_W+:PRODUCT_W]};
        high_group_next[group_index*HIGH_GROUP_W+:HIGH_GROUP_W] =
            high_group_next[group_index*HIGH_GROUP_W+:HIGH_GROUP_W]
            + {{(HIGH_GROUP_W - HIGH_W) {high_product_reg[(group_index*GROUP+term)*HIGH_W+HIGH_W-1]}},
               high_product_reg[(group_index*GROUP+term)*HIGH_W+:HIGH_W]};
      end
    end
  end

  always @(posedge clk) begin
    low_group_reg  <= low_group_next;
    high_group_reg <= high_group_next;
  end

  // second tree level, tree a takes the low half
  always @(*) begin
    tree_a_next = {TREE_A_W{1'b0}};
    tree_b_next = {TREE_B_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      tree_a_next = tree_a_next
          + {{(TREE_A_W - LOW_GROUP_W) {low_group_reg[group_index*LOW_GROUP_W+LOW_GROUP_W-1]}},
             low_group_reg[group_index*LOW_GROUP_W+:LOW_GROUP_W]};
      tree_b_next = tree_b_next
          + {{(TREE_B_W - HIGH_GROUP_W) {high_group_reg[group_index*HIGH_GROUP_W+HIGH_GROUP_W-1]}},
             high_group_reg[group_index*HIGH_GROUP_W+:HIGH_GROUP_W]};
    end
  end

  always @(posedge clk) begin
    tree_a_reg <= tree_a_next;
    tree_b_reg <= tree_b_next;
  end

  // shift at the tree output, type A of the bit-split inner-product module in
  // "Hardware Acceleration of Fully Quantized BERT for Efficient Natural
  // Language Processing", section III-B
  assign tree_a_wide = {{(RESULT_W - TREE_A_W) {tree_a_reg[TREE_A_W-1]}}, tree_a_reg};
  assign tree_b_wide = {{(RESULT_W - TREE_B_W) {tree_b_reg[TREE_B_W-1]}}, tree_b_reg};

  always @(posedge clk) begin
    if (tree_wide) begin
      result_reg <= tree_a_wide + (tree_b_wide <<< NIBBLE_SHIFT);
    end else begin
      result_reg <= tree_a_wide + tree_b_wide;
    end
  end

  assign result = {{(SUM_W - RESULT_W) {result_reg[RESULT_W-1]}}, result_reg};

endmodule
