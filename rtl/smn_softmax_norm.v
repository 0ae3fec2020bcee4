module smn_softmax_norm (
    input  wire         clk,
    input  wire         rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire         abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire [  3:0] last_beat,
    input  wire         recip_avail,
    input  wire [ 24:0] recip_value,
    output wire         recip_pop,
    input  wire         beat_room,
    output wire         exp_rd_en,
    output wire [  5:0] exp_rd_addr,
    input  wire [255:0] exp_rd_data,
    output wire         out_valid,
    output wire [255:0] out_data,
    output wire         busy
);

  // sixteen keys per cycle, so a 32-byte beat takes two cycles
  localparam LANES = 16;
  localparam HALF_W = LANES * 8;
  localparam RECIP_W = 25;
  localparam PRODUCT_W = 32;
  localparam KEPT_W = PRODUCT_W - 15;
  localparam ROUND_W = KEPT_W;
  localparam [ROUND_W-1:0] P_MAX = 255;

  integer               lane;

  // half-beat sequencer
  reg                   active_reg;
  reg                   half_reg;
  reg     [        3:0] beat_reg;
  reg     [        5:0] exp_ptr_reg;
  reg     [RECIP_W-1:0] row_recip_reg;

  wire                  start = !active_reg && recip_avail && beat_room;
  wire                  slot = start || (active_reg && (half_reg || beat_room));
  wire                  slot_last = slot && half_reg && (beat_reg == last_beat);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      active_reg  <= 1'b0;
      half_reg    <= 1'b0;
      beat_reg    <= 4'd0;
      exp_ptr_reg <= 6'd0;
    end else if (slot) begin
      active_reg <= !slot_last;
      half_reg   <= !half_reg;
      if (half_reg) begin
        beat_reg <= slot_last ? 4'd0 : beat_reg + 1'b1;
      end else begin
        exp_ptr_reg <= exp_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      row_recip_reg <= recip_value;
    end
  end

  assign recip_pop   = start;
  assign exp_rd_en   = slot && !half_reg;
  assign exp_rd_addr = exp_ptr_reg;

  // exponentials of the half
  reg               y1_valid_reg;
  reg               y1_half_reg;
  reg [RECIP_W-1:0] y1_recip_reg;
  reg [ HALF_W-1:0] y1_upper_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      y1_valid_reg <= 1'b0;
    end else begin
      y1_valid_reg <= slot;
    end
  end

  always @(posedge clk) begin
    y1_half_reg  <= half_reg;
    y1_recip_reg <= start ? recip_value : row_recip_reg;
    if (y1_valid_reg && !y1_half_reg) begin
      y1_upper_reg <= exp_rd_data[255:HALF_W];
    end
  end

  reg               y2_valid_reg;
  reg               y2_half_reg;
  (* keep *)reg [RECIP_W-1:0] y2_recip_reg [0:LANES/4-1];
  reg [ HALF_W-1:0] y2_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      y2_valid_reg <= 1'b0;
    end else begin
      y2_valid_reg <= y1_valid_reg;
    end
  end

  // each group of four lanes reads a copy of the reciprocal of its own,
  // which synthesis must keep apart, to keep the loads of the products low
  integer copy;

  always @(posedge clk) begin
    y2_half_reg <= y1_half_reg;
    for (copy = 0; copy < LANES / 4; copy = copy + 1) begin
      y2_recip_reg[copy] <= y1_recip_reg;
    end
    y2_exp_reg <= y1_half_reg ? y1_upper_reg : exp_rd_data[HALF_W-1:0];
  end

  // nibble products
  // the two nibbles of an exponential are multiplied apart, as sums of
  // shifted reciprocals, and joined in the next stage. a whole byte in one
  // stage put the recoding and its large fan-out ahead of the carry chain
  localparam NIBBLE_W = RECIP_W + 4;

  reg                      y3_valid_reg;
  reg                      y3_half_reg;
  reg [LANES*NIBBLE_W-1:0] y3_low_product_reg;
  reg [LANES*NIBBLE_W-1:0] y3_high_product_reg;
  reg [LANES*NIBBLE_W-1:0] low_product;
  reg [LANES*NIBBLE_W-1:0] high_product;

  function [NIBBLE_W-1:0] nibble_times;
    input [3:0] nibble;
    input [RECIP_W-1:0] recip;
    begin
      nibble_times = ({NIBBLE_W{nibble[0]}} & {4'd0, recip}) +
                     ({NIBBLE_W{nibble[1]}} & {3'd0, recip, 1'd0}) +
                     ({NIBBLE_W{nibble[2]}} & {2'd0, recip, 2'd0}) +
                     ({NIBBLE_W{nibble[3]}} & {1'd0, recip, 3'd0});
    end
  endfunction

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      low_product[lane*NIBBLE_W+:NIBBLE_W] =
          nibble_times(y2_exp_reg[lane*8+:4], y2_recip_reg[lane/4]);
      high_product[lane*NIBBLE_W+:NIBBLE_W] =
          nibble_times(y2_exp_reg[lane*8+4+:4], y2_recip_reg[lane/4]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      y3_valid_reg <= 1'b0;
    end else begin
      y3_valid_reg <= y2_valid_reg;
    end
  end

  always @(posedge clk) begin
    y3_half_reg         <= y2_half_reg;
    y3_low_product_reg  <= low_product;
    y3_high_product_reg <= high_product;
  end

  // whole product, rounding and saturation
  // the product is kept modulo 2^32, and adding 2^15
  // carries into bit 16 exactly when bit 15 is set
  reg [HALF_W-1:0] probability;
  reg [ROUND_W-1:0] rounded;
  reg [KEPT_W-1:0] kept;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] product;
  reg [NIBBLE_W-1:0] high_nibble_product;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      high_nibble_product = y3_high_product_reg[lane*NIBBLE_W+:NIBBLE_W];
      product = {{(PRODUCT_W - NIBBLE_W) {1'b0}}, y3_low_product_reg[lane*NIBBLE_W+:NIBBLE_W]} +
                {high_nibble_product[PRODUCT_W-5:0], 4'd0};
      kept = product[PRODUCT_W-1:15];
      rounded = {1'b0, kept[KEPT_W-1:1]} + {{(ROUND_W - 1) {1'b0}}, kept[0]};
      probability[lane*8+:8] = (rounded > P_MAX) ? 8'hff : rounded[7:0];
    end
  end

  reg              y4_valid_reg;
  reg              y4_half_reg;
  reg [HALF_W-1:0] y4_prob_reg;
  reg [HALF_W-1:0] lower_prob_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      y4_valid_reg <= 1'b0;
    end else begin
      y4_valid_reg <= y3_valid_reg;
    end
  end

  always @(posedge clk) begin
    y4_half_reg <= y3_half_reg;
    y4_prob_reg <= probability;
    if (y4_valid_reg && !y4_half_reg) begin
      lower_prob_reg <= y4_prob_reg;
    end
  end

  assign out_valid = rst_n && y4_valid_reg && y4_half_reg;
  assign out_data  = {y4_prob_reg, lower_prob_reg};
  assign busy      = active_reg || y1_valid_reg || y2_valid_reg || y3_valid_reg || y4_valid_reg;

endmodule
