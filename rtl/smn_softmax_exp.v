module smn_softmax_exp (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire          abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire [2047:0] exp_table,
    input  wire [ 511:0] valid_keys,
    input  wire [   3:0] last_beat,
    input  wire          max_avail,
    input  wire [   7:0] max_value,
    output wire          max_pop,
    input  wire          row_room,
    input  wire          beat_room,
    output wire          score_rd_en,
    output wire [   5:0] score_rd_addr,
    input  wire [ 255:0] score_rd_data,
    output wire          exp_wr_en,
    output wire [   5:0] exp_wr_addr,
    output wire [ 255:0] exp_wr_data,
    output wire          sum_valid,
    output wire [  16:0] sum,
    output wire          busy
);

  // sixteen keys per cycle, so a 32-byte beat takes two cycles
  localparam LANES = 16;
  localparam HALF_W = LANES * 8;
  localparam GROUPS = 4;
  localparam GROUP_LANES = LANES / GROUPS;
  localparam PART_W = 10;
  localparam TOTAL_W = 12;
  localparam SUM_W = 17;

  integer       lane;
  integer       group;

  // half-beat sequencer
  reg           active_reg;
  reg           half_reg;
  reg     [3:0] beat_reg;
  reg     [5:0] score_ptr_reg;
  reg     [7:0] row_max_reg;

  wire          start = !active_reg && max_avail && row_room && beat_room;
  wire          slot = start || (active_reg && (half_reg || beat_room));
  wire          slot_last = slot && half_reg && (beat_reg == last_beat);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      active_reg    <= 1'b0;
      half_reg      <= 1'b0;
      beat_reg      <= 4'd0;
      score_ptr_reg <= 6'd0;
    end else if (slot) begin
      active_reg <= !slot_last;
      half_reg   <= !half_reg;
      if (half_reg) begin
        beat_reg <= slot_last ? 4'd0 : beat_reg + 1'b1;
      end else begin
        score_ptr_reg <= score_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      row_max_reg <= max_value;
    end
  end

  assign max_pop       = start;
  assign score_rd_en   = slot && !half_reg;
  assign score_rd_addr = score_ptr_reg;

  // scores of the half
  reg         x1_valid_reg;
  reg         x1_half_reg;
  reg         x1_first_reg;
  reg         x1_last_reg;
  reg [  3:0] x1_beat_reg;
  reg [  7:0] x1_max_reg;
  reg [127:0] x1_upper_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      x1_valid_reg <= 1'b0;
    end else begin
      x1_valid_reg <= slot;
    end
  end

  always @(posedge clk) begin
    x1_half_reg  <= half_reg;
    x1_first_reg <= start;
    x1_last_reg  <= slot_last;
    x1_beat_reg  <= beat_reg;
    x1_max_reg   <= start ? max_value : row_max_reg;
    if (x1_valid_reg && !x1_half_reg) begin
      x1_upper_reg <= score_rd_data[255:HALF_W];
    end
  end

  wire [  4:0] x1_part = {x1_beat_reg, x1_half_reg};
  wire [127:0] x1_score = x1_half_reg ? x1_upper_reg : score_rd_data[HALF_W-1:0];

  reg          x2_valid_reg;
  reg          x2_half_reg;
  reg          x2_first_reg;
  reg          x2_last_reg;
  reg  [  7:0] x2_max_reg;
  reg  [127:0] x2_score_reg;
  reg  [ 15:0] x2_keys_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      x2_valid_reg <= 1'b0;
    end else begin
      x2_valid_reg <= x1_valid_reg;
    end
  end

  always @(posedge clk) begin
    x2_half_reg  <= x1_half_reg;
    x2_first_reg <= x1_first_reg;
    x2_last_reg  <= x1_last_reg;
    x2_max_reg   <= x1_max_reg;
    x2_score_reg <= x1_score;
    x2_keys_reg  <= valid_keys[x1_part*LANES+:LANES];
  end

  // table lookup, a valid score never exceeds the maximum so the 8-bit
  // difference is the table index
  reg [HALF_W-1:0] exp_value;
  reg [       7:0] index;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      index = x2_max_reg - x2_score_reg[lane*8+:8];
      exp_value[lane*8+:8] = x2_keys_reg[lane] ? exp_table[index*8+:8] : 8'd0;
    end
  end

  reg              x3_valid_reg;
  reg              x3_half_reg;
  reg              x3_first_reg;
  reg              x3_last_reg;
  reg [HALF_W-1:0] x3_exp_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      x3_valid_reg <= 1'b0;
    end else begin
      x3_valid_reg <= x2_valid_reg;
    end
  end

  always @(posedge clk) begin
    x3_half_reg  <= x2_half_reg;
    x3_first_reg <= x2_first_reg;
    x3_last_reg  <= x2_last_reg;
    x3_exp_reg   <= exp_value;
  end

  // exponential buffer write, one beat per two halves
  reg [HALF_W-1:0] lower_exp_reg;
  reg [       5:0] exp_ptr_reg;

  always @(posedge clk) begin
    if (x3_valid_reg && !x3_half_reg) begin
      lower_exp_reg <= x3_exp_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      exp_ptr_reg <= 6'd0;
    end else if (exp_wr_en) begin
      exp_ptr_reg <= exp_ptr_reg + 1'b1;
    end
  end

  assign exp_wr_en   = x3_valid_reg && x3_half_reg;
  assign exp_wr_addr = exp_ptr_reg;
  assign exp_wr_data = {x3_exp_reg, lower_exp_reg};

  // row sum
  reg [GROUPS*PART_W-1:0] part_sum;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      part_sum[group*PART_W+:PART_W] = {PART_W{1'b0}};
      for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin
        part_sum[group*PART_W+:PART_W] = part_sum[group*PART_W+:PART_W] +
            {{(PART_W - 8) {1'b0}}, x3_exp_reg[(group*GROUP_LANES+lane)*8+:8]};
      end
    end
  end

  reg                     x4_valid_reg;
  reg                     x4_first_reg;
  reg                     x4_last_reg;
  reg [GROUPS*PART_W-1:0] x4_part_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      x4_valid_reg <= 1'b0;
    end else begin
      x4_valid_reg <= x3_valid_reg;
    end
  end

  always @(posedge clk) begin
    x4_first_reg <= x3_first_reg;
    x4_last_reg  <= x3_last_reg;
    x4_part_reg  <= part_sum;
  end

  wire [TOTAL_W-1:0] half_total =
      ({2'b00, x4_part_reg[0+:PART_W]} + {2'b00, x4_part_reg[PART_W+:PART_W]}) +
      ({2'b00, x4_part_reg[2*PART_W+:PART_W]} + {2'b00, x4_part_reg[3*PART_W+:PART_W]});

  reg [SUM_W-1:0] sum_reg;
  reg sum_valid_reg;

  always @(posedge clk) begin
    if (x4_valid_reg) begin
      sum_reg <= (x4_first_reg ? {SUM_W{1'b0}} : sum_reg) +
                 {{(SUM_W - TOTAL_W) {1'b0}}, half_total};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= x4_valid_reg && x4_last_reg;
    end
  end

  assign sum_valid = rst_n && sum_valid_reg;
  assign sum = sum_reg;
  assign busy = active_reg || x1_valid_reg || x2_valid_reg || x3_valid_reg || x4_valid_reg ||
                sum_valid_reg;

endmodule
