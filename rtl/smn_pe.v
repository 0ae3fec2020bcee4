module smn_pe #(
    parameter PE_MULTS = 32
) (
    input  wire                  clk,
    input  wire [PE_MULTS*8-1:0] act,
    input  wire                  act_signed,
    input  wire                  wide,
    input  wire                  load,
    input  wire [PE_MULTS*4-1:0] shadow,
    output wire [          31:0] result
);

  localparam HALF = PE_MULTS / 2;
  localparam GROUP = 4;
  localparam GROUPS = HALF / GROUP;
  localparam PRODUCT_W = 13;
  localparam GROUP_W = PRODUCT_W + 2;
  localparam TREE_W = GROUP_W + $clog2(GROUPS) + 1;
  localparam SUM_W = 32;
  localparam NIBBLE_SHIFT = 4;

  // operands
  reg         [        PE_MULTS*8-1:0] act_reg;
  reg         [        PE_MULTS*4-1:0] weight_reg;
  reg                                  act_signed_reg;
  reg                                  operand_wide_reg;

  // products and adder trees
  reg         [PE_MULTS*PRODUCT_W-1:0] product_reg;
  reg                                  product_wide_reg;
  reg         [  2*GROUPS*GROUP_W-1:0] group_reg;
  reg                                  group_wide_reg;
  reg signed  [            TREE_W-1:0] tree_a_reg;
  reg signed  [            TREE_W-1:0] tree_b_reg;
  reg                                  tree_wide_reg;
  reg signed  [             SUM_W-1:0] result_reg;

  wire        [PE_MULTS*PRODUCT_W-1:0] product;
  reg         [  2*GROUPS*GROUP_W-1:0] group_next;
  reg signed  [            TREE_W-1:0] tree_a_next;
  reg signed  [            TREE_W-1:0] tree_b_next;
  wire signed [             SUM_W-1:0] tree_a_wide;
  wire signed [             SUM_W-1:0] tree_b_wide;

  // the stationary tile moves in with the first row that uses it
  always @(posedge clk) begin
    act_reg          <= act;
    act_signed_reg   <= act_signed;
    operand_wide_reg <= wide;
    if (load) begin
      weight_reg <= shadow;
    end
  end

  // multipliers
  genvar m;
  generate
    for (m = 0; m < PE_MULTS; m = m + 1) begin : g_mult
      smn_bim_mult u_mult (
          .a       (act_reg[m*8+:8]),
          .a_signed(act_signed_reg),
          .w       (weight_reg[m*4+:4]),
          .w_signed(m >= HALF || !operand_wide_reg),
          .product (product[m*PRODUCT_W+:PRODUCT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    product_reg      <= product;
    product_wide_reg <= operand_wide_reg;
  end

  // first tree level, groups of four products
  integer group_index;
  integer term;
  always @(*) begin
    group_next = {(2 * GROUPS * GROUP_W) {1'b0}};
    for (group_index = 0; group_index < 2 * GROUPS; group_index = group_index + 1) begin
      for (term = 0; term < GROUP; term = term + 1) begin
        group_next[group_index*GROUP_W+:GROUP_W] =
            group_next[group_index*GROUP_W+:GROUP_W]
            + {{(GROUP_W - PRODUCT_W) {product_reg[(group_index*GROUP+term)*PRODUCT_W+PRODUCT_W-1]}},
               product_reg[(group_index*GROUP+term)*PRODUCT_W+:PRODUCT_W]};
      end
    end
  end

  always @(posedge clk) begin
    group_reg      <= group_next;
    group_wide_reg <= product_wide_reg;
  end

  // second tree level, tree a takes the low half
  always @(*) begin
    tree_a_next = {TREE_W{1'b0}};
    tree_b_next = {TREE_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      tree_a_next = tree_a_next
          + {{(TREE_W - GROUP_W) {group_reg[group_index*GROUP_W+GROUP_W-1]}},
             group_reg[group_index*GROUP_W+:GROUP_W]};
      tree_b_next = tree_b_next
          + {{(TREE_W - GROUP_W) {group_reg[(GROUPS+group_index)*GROUP_W+GROUP_W-1]}},
             group_reg[(GROUPS+group_index)*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    tree_a_reg    <= tree_a_next;
    tree_b_reg    <= tree_b_next;
    tree_wide_reg <= group_wide_reg;
  end

  // shift at the tree output, type A of the bit-split inner-product module in
  // "Hardware Acceleration of Fully Quantized BERT for Efficient Natural
  // Language Processing", section III-B
  assign tree_a_wide = {{(SUM_W - TREE_W) {tree_a_reg[TREE_W-1]}}, tree_a_reg};
  assign tree_b_wide = {{(SUM_W - TREE_W) {tree_b_reg[TREE_W-1]}}, tree_b_reg};

  always @(posedge clk) begin
    if (tree_wide_reg) begin
      result_reg <= tree_a_wide + (tree_b_wide <<< NIBBLE_SHIFT);
    end else begin
      result_reg <= tree_a_wide + tree_b_wide;
    end
  end

  assign result = result_reg;

endmodule
