`include "smn_defs.vh"

module smn_isqrt #(
    parameter TAG_W = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      in_valid,
    input  wire [ `SMN_LN_VAR_W-1:0] in_value,
    input  wire [         TAG_W-1:0] in_tag,
    output wire                      out_valid,
    output wire [`SMN_LN_ROOT_W-1:0] out_root,
    output wire [         TAG_W-1:0] out_tag
);

  localparam VAR_W = `SMN_LN_VAR_W;
  localparam ROOT_W = `SMN_LN_ROOT_W;
  localparam STAGES = ROOT_W;

  // the remainder is 2^62 - r*r*V and the scaled term r*V, which stays below
  // 2^31 * sqrt(V)
  localparam REM_W = 2 * ROOT_W - 1;
  localparam TRIAL_W = REM_W + 2;
  localparam SCALED_W = ROOT_W - 1 + (VAR_W + 1) / 2;
  localparam [REM_W-1:0] LIMIT = {1'b1, {(REM_W - 1) {1'b0}}};

  genvar stage;

  wire [             STAGES:0] valid_chain;
  wire [     STAGES*VAR_W-1:0] value_chain;
  wire [     STAGES*REM_W-1:0] rem_chain;
  wire [  STAGES*SCALED_W-1:0] scaled_chain;
  wire [(STAGES+1)*ROOT_W-1:0] root_chain;
  wire [ (STAGES+1)*TAG_W-1:0] tag_chain;

  assign valid_chain[0]             = in_valid;
  assign value_chain[VAR_W-1:0]     = in_value;
  assign rem_chain[REM_W-1:0]       = LIMIT;
  assign scaled_chain[SCALED_W-1:0] = {SCALED_W{1'b0}};
  assign root_chain[ROOT_W-1:0]     = {ROOT_W{1'b0}};
  assign tag_chain[TAG_W-1:0]       = in_tag;

  // one result bit per stage, from the top
  //
  // each stage takes two cycles, because synthesis builds the trial subtract
  // as a ripple chain that does not fit one cycle at full width. The first
  // cycle reduces the trial to two terms and adds their low part, and the
  // second adds the high part with its carry, which gives the sign, and
  // steers the remainder and r*V by it. The add of r*V is split alike.
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam BIT = ROOT_W - 1 - stage;

      // the low part takes four sevenths of the bits that the trial changes,
      // since the high part also drives the select
      localparam SPLIT = BIT + 1 + (4 * (TRIAL_W - 1 - BIT)) / 7;
      localparam HIGH_W = TRIAL_W - SPLIT;
      localparam SCALED_SPLIT = BIT + (SCALED_W - BIT) / 2;

      wire [   VAR_W-1:0] value = value_chain[stage*VAR_W+:VAR_W];
      wire [   REM_W-1:0] rem = rem_chain[stage*REM_W+:REM_W];
      wire [SCALED_W-1:0] scaled = scaled_chain[stage*SCALED_W+:SCALED_W];
      wire [  ROOT_W-1:0] root = root_chain[stage*ROOT_W+:ROOT_W];

      // (r + 2^b)^2 V = r^2 V + 2^(b+1) r V + 2^(2b) V
      wire [   REM_W-1:0] scaled_term = {{(REM_W - SCALED_W) {1'b0}}, scaled} << (BIT + 1);
      wire [   REM_W-1:0] value_term = {{(REM_W - VAR_W) {1'b0}}, value} << (2 * BIT);
      wire                too_big;

      // value bits shifted past the remainder make the trial fail outright
      if (2 * BIT + VAR_W > REM_W) begin : g_wide
        assign too_big = |value[VAR_W-1:REM_W-2*BIT];
      end else begin : g_narrow
        assign too_big = 1'b0;
      end

      // rem - a - b is rem + ~a + ~b + 2, and the carry-save form of the
      // first three terms leaves bit 0 of the carry word free for one of the
      // two ones
      wire [TRIAL_W-1:0] minuend = {2'b00, rem};
      wire [TRIAL_W-1:0] scaled_inverse = ~{2'b00, scaled_term};
      wire [TRIAL_W-1:0] value_inverse = ~{2'b00, value_term};
      wire [TRIAL_W-1:0] partial_sum = minuend ^ scaled_inverse ^ value_inverse;
      wire [ TRIAL_W-2:0] partial_majority =
          (minuend[TRIAL_W-2:0] & scaled_inverse[TRIAL_W-2:0]) |
          (minuend[TRIAL_W-2:0] & value_inverse[TRIAL_W-2:0]) |
          (scaled_inverse[TRIAL_W-2:0] & value_inverse[TRIAL_W-2:0]);
      wire [TRIAL_W-1:0] partial_carry = {partial_majority, 1'b1};
      wire [   SPLIT:0] low_total = {1'b0, partial_sum[SPLIT-1:0]} +
                                     {1'b0, partial_carry[SPLIT-1:0]} + 1'b1;

      // low part of the trial
      reg trial_valid_reg;
      reg trial_allowed_reg;
      reg [ROOT_W-1:0] trial_root_reg;
      reg [TAG_W-1:0] trial_tag_reg;
      reg trial_low_carry_reg;
      reg [HIGH_W-1:0] trial_high_sum_reg;
      reg [HIGH_W-1:0] trial_high_carry_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          trial_valid_reg <= 1'b0;
        end else begin
          trial_valid_reg <= valid_chain[stage];
        end
      end

      always @(posedge clk) begin
        trial_allowed_reg    <= !too_big && (value != {VAR_W{1'b0}});
        trial_root_reg       <= root;
        trial_tag_reg        <= tag_chain[stage*TAG_W+:TAG_W];
        trial_low_carry_reg  <= low_total[SPLIT];
        trial_high_sum_reg   <= partial_sum[TRIAL_W-1:SPLIT];
        trial_high_carry_reg <= partial_carry[TRIAL_W-1:SPLIT];
      end

      // high part and select
      wire [HIGH_W-1:0] high_total = trial_high_sum_reg + trial_high_carry_reg +
                                     {{(HIGH_W - 1) {1'b0}}, trial_low_carry_reg};
      wire take = trial_allowed_reg && !high_total[HIGH_W-1];

      reg valid_reg;
      reg [ROOT_W-1:0] root_reg;
      reg [TAG_W-1:0] tag_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= trial_valid_reg;
        end
      end

      always @(posedge clk) begin
        tag_reg <= trial_tag_reg;
        root_reg <= take ? trial_root_reg | ({{(ROOT_W - 1) {1'b0}}, 1'b1} << BIT) : trial_root_reg;
      end

      assign valid_chain[stage+1]                 = valid_reg;
      assign root_chain[(stage+1)*ROOT_W+:ROOT_W] = root_reg;
      assign tag_chain[(stage+1)*TAG_W+:TAG_W]    = tag_reg;

      // the last stage needs only its result bit
      if (stage < STAGES - 1) begin : g_carry
        wire [SCALED_W-1:0] scaled_step = {{(SCALED_W - VAR_W) {1'b0}}, value} << BIT;
        wire [SCALED_SPLIT:0] scaled_low = {1'b0, scaled[SCALED_SPLIT-1:0]} +
                                           {1'b0, scaled_step[SCALED_SPLIT-1:0]};

        reg [SPLIT-1:0] trial_low_reg;
        reg [VAR_W-1:0] trial_value_reg;
        reg [REM_W-1:0] trial_rem_reg;
        reg [SCALED_W-1:0] trial_scaled_reg;
        reg [SCALED_SPLIT-1:0] trial_scaled_low_reg;
        reg trial_scaled_carry_reg;
        reg [SCALED_W-1:SCALED_SPLIT] trial_step_reg;

        always @(posedge clk) begin
          trial_low_reg          <= low_total[SPLIT-1:0];
          trial_value_reg        <= value;
          trial_rem_reg          <= rem;
          trial_scaled_reg       <= scaled;
          trial_scaled_low_reg   <= scaled_low[SCALED_SPLIT-1:0];
          trial_scaled_carry_reg <= scaled_low[SCALED_SPLIT];
          trial_step_reg         <= scaled_step[SCALED_W-1:SCALED_SPLIT];
        end

        wire [SCALED_W-SCALED_SPLIT-1:0] scaled_high =
            trial_scaled_reg[SCALED_W-1:SCALED_SPLIT] + trial_step_reg +
            {{(SCALED_W - SCALED_SPLIT - 1) {1'b0}}, trial_scaled_carry_reg};

        reg [VAR_W-1:0] value_reg;
        reg [REM_W-1:0] rem_reg;
        reg [SCALED_W-1:0] scaled_reg;

        always @(posedge clk) begin
          value_reg <= trial_value_reg;
          if (take) begin
            rem_reg    <= {high_total[REM_W-SPLIT-1:0], trial_low_reg};
            scaled_reg <= {scaled_high, trial_scaled_low_reg};
          end else begin
            rem_reg    <= trial_rem_reg;
            scaled_reg <= trial_scaled_reg;
          end
        end

        assign value_chain[(stage+1)*VAR_W+:VAR_W]        = value_reg;
        assign rem_chain[(stage+1)*REM_W+:REM_W]          = rem_reg;
        assign scaled_chain[(stage+1)*SCALED_W+:SCALED_W] = scaled_reg;
      end
    end
  endgenerate

  assign out_valid = rst_n && valid_chain[STAGES];
  assign out_root  = root_chain[STAGES*ROOT_W+:ROOT_W];
  assign out_tag   = tag_chain[STAGES*TAG_W+:TAG_W];

endmodule
