module smn_softmax_max (
    input  wire         clk,
    input  wire         rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire         abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire         in_valid,
    input  wire         in_first,
    input  wire         in_last,
    input  wire [255:0] in_data,
    input  wire [ 31:0] in_keys,
    output wire         out_valid,
    output wire [  7:0] out_max,
    output wire         busy
);

  localparam LANES = 32;
  localparam GROUPS = 4;
  localparam [7:0] MASKED = 8'h80;

  function [7:0] larger;
    input [7:0] a;
    input [7:0] b;
    begin
      larger = ($signed(a) > $signed(b)) ? a : b;
    end
  endfunction

  integer         lane;
  integer         group;

  // masked scores
  reg             s1_valid_reg;
  reg             s1_first_reg;
  reg             s1_last_reg;
  reg     [255:0] s1_score_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_first_reg <= in_first;
    s1_last_reg  <= in_last;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      s1_score_reg[lane*8+:8] <= in_keys[lane] ? in_data[lane*8+:8] : MASKED;
    end
  end

  // maximum of each group of eight, as a tree of three levels
  reg [ LANES*4-1:0] pair_max;
  reg [ LANES*2-1:0] quad_max;
  reg [GROUPS*8-1:0] group_max;

  always @(*) begin
    for (lane = 0; lane < LANES / 2; lane = lane + 1) begin
      pair_max[lane*8+:8] = larger(s1_score_reg[2*lane*8+:8], s1_score_reg[(2*lane+1)*8+:8]);
    end
    for (lane = 0; lane < LANES / 4; lane = lane + 1) begin
      quad_max[lane*8+:8] = larger(pair_max[2*lane*8+:8], pair_max[(2*lane+1)*8+:8]);
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_max[group*8+:8] = larger(quad_max[2*group*8+:8], quad_max[(2*group+1)*8+:8]);
    end
  end

  reg                s2_valid_reg;
  reg                s2_first_reg;
  reg                s2_last_reg;
  reg [GROUPS*8-1:0] s2_group_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_first_reg <= s1_first_reg;
    s2_last_reg  <= s1_last_reg;
    s2_group_reg <= group_max;
  end

  // running maximum of the row
  wire [7:0] beat_max = larger(
      larger(
          s2_group_reg[7:0], s2_group_reg[15:8]
      ),
      larger(
          s2_group_reg[23:16], s2_group_reg[31:24])
  );

  reg [7:0] row_max_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      row_max_reg <= s2_first_reg ? beat_max : larger(row_max_reg, beat_max);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= s2_valid_reg && s2_last_reg;
    end
  end

  assign out_valid = rst_n && done_reg;
  assign out_max   = row_max_reg;
  assign busy      = s1_valid_reg || s2_valid_reg || done_reg;

endmodule
