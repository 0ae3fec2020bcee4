`include "smn_defs.vh"

module smn_isqrt #(
    parameter TAG_W = 1,
    // 1 when bits 1 and 0 of every value equal bit 0 of its tag, as for the
    // layer norm's V = H*S2 - S1*S1 with the tag S1 and H a multiple of 4.
    // in_value[1:0] are then not read, and r[31] stays clear, since V is
    // never 1
    parameter LOW_FROM_TAG = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      in_valid,
    // bits 1 and 0 go unread with LOW_FROM_TAG set
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `SMN_LN_VAR_W-1:0] in_value,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam SCALED_W = ROOT_W - 1 + (VAR_W + 1) / 2;

  // value bits that come from the tag, and top bits of r that stay clear
  localparam LOW = 2 * LOW_FROM_TAG;
  localparam SKIP = LOW_FROM_TAG;

  genvar stage;

  // one result bit per stage, from the top
  //
  // stages hold only the bits that can change. Before the stage of bit b, r
  // is a multiple of 2^(b+1), so the remainder is a multiple of 2^(2b+2) and
  // r*V of 2^(b+1), and r*V stays at or below 2^(61-b). Bit 2b+2 of the
  // remainder equals bit b+1 of r*V (both are V[0] times the last result
  // bit), so it is kept there alone. The first two stages decide r[31:30]
  // from V, and the third derives its remainder and r*V from them.
  //
  // each chain gives every stage a slot of full width, and a stage reads the
  // low part that it needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               STAGES:0] valid_chain;
  wire [       STAGES*VAR_W-1:0] value_chain;
  wire [      STAGES*ROOT_W-1:0] root_chain;
  wire [   (STAGES+1)*TAG_W-1:0] tag_chain;
  wire [   (STAGES-3)*REM_W-1:0] rem_chain;
  wire [(STAGES-3)*SCALED_W-1:0] scaled_chain;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_chain[0]         = in_valid;
  assign value_chain[VAR_W-1:0] = {in_value[VAR_W-1:LOW], {LOW{1'b0}}};
  assign tag_chain[TAG_W-1:0]   = in_tag;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam BIT = ROOT_W - 1 - stage;

      // the first two stages read V in their second cycle only
      wire [TAG_W-1:0] tag = tag_chain[stage*TAG_W+:TAG_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VAR_W-1:0] value = {value_chain[stage*VAR_W+LOW+:VAR_W-LOW], {LOW{tag[0]}}};
      /* verilator lint_on UNUSEDSIGNAL */

      reg trial_valid_reg;
      reg [TAG_W-1:0] trial_tag_reg;
      reg valid_reg;
      reg [TAG_W-1:0] tag_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          trial_valid_reg <= 1'b0;
          valid_reg       <= 1'b0;
        end else begin
          trial_valid_reg <= valid_chain[stage];
          valid_reg       <= trial_valid_reg;
        end
      end

      always @(posedge clk) begin
        trial_tag_reg <= tag;
        tag_reg       <= trial_tag_reg;
      end

      assign valid_chain[stage+1]              = valid_reg;
      assign tag_chain[(stage+1)*TAG_W+:TAG_W] = tag_reg;

      // the last stage holds no value
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VAR_W-1:0] value_held;
      /* verilator lint_on UNUSEDSIGNAL */

      if (stage < STAGES - 1) begin : g_pass
        reg [VAR_W-1:LOW] trial_value_reg;
        reg [VAR_W-1:LOW] value_reg;

        always @(posedge clk) begin
          trial_value_reg <= value[VAR_W-1:LOW];
          value_reg       <= trial_value_reg;
        end

        assign value_held = {trial_value_reg, {LOW{trial_tag_reg[0]}}};
        assign value_chain[(stage+1)*VAR_W+:VAR_W] = {value_reg, {LOW{1'b0}}};
      end else begin : g_end
        assign value_held = {VAR_W{1'b0}};
      end

      if (stage == 0) begin : g_first
        // r*r*V <= 2^62 holds for the top bit alone when V is 1
        if (SKIP) begin : g_clear
          assign root_chain[ROOT_W-1:0] = {ROOT_W{1'b0}};
        end else begin : g_decide
          reg root_reg;

          always @(posedge clk) begin
            root_reg <= (value_held == {{(VAR_W - 1) {1'b0}}, 1'b1});
          end

          assign root_chain[ROOT_W-1:0] = {{(ROOT_W - 1) {1'b0}}, root_reg};
        end
      end else if (stage == 1) begin : g_second
        // with the top bit set nothing more fits, and without it the next
        // bit fits for V up to 4
        wire top_held;

        if (SKIP) begin : g_clear
          assign top_held = 1'b0;
        end else begin : g_keep
          reg trial_root_reg;

          always @(posedge clk) begin
            trial_root_reg <= root_chain[0];
          end

          assign top_held = trial_root_reg;
        end

        wire take = !top_held && (value_held != {VAR_W{1'b0}}) &&
                    (value_held <= {{(VAR_W - 3) {1'b0}}, 3'd4});

        reg [1-SKIP:0] root_reg;

        if (SKIP) begin : g_one
          always @(posedge clk) begin
            root_reg <= take;
          end
        end else begin : g_two
          always @(posedge clk) begin
            root_reg <= {top_held, take};
          end
        end

        assign root_chain[ROOT_W+:ROOT_W] = {{(ROOT_W - 2) {1'b0}}, {SKIP{1'b0}}, root_reg};
      end else begin : g_step
        // remainder bits 2b+3 and up, r*V bits b+1 and up
        localparam REM_IN_W = REM_W - 2 * BIT - 3;
        localparam SCALED_TOP = (REM_W - 2 - BIT < SCALED_W) ? REM_W - 2 - BIT : SCALED_W - 1;
        localparam SCALED_IN_W = SCALED_TOP - BIT;

        // the trial in units of 2^(2b) is 8 * (rem - r*V/2^(b+2) - V/8) - V mod 8,
        // so its sign is that of d = rem - r*V/2^(b+2) - V/8 - (V mod 8 != 0)
        localparam DIFF_W = REM_IN_W + 2;
        localparam TERM_W = (VAR_W - 3 < REM_IN_W) ? VAR_W - 3 : REM_IN_W;
        // only the remainder reaches above the mixed bits
        localparam MIXED_W = (SCALED_IN_W - 1 > TERM_W) ? SCALED_IN_W - 1 : TERM_W;
        // the low part takes four sevenths of the remainder bits, since the
        // high part also drives the select
        localparam SPLIT = (4 * REM_IN_W) / 7;
        localparam HIGH_W = DIFF_W - SPLIT;
        // -V mod 8 has bit 1 clear when V[1] equals V[0], which leaves the
        // lowest bit of every remainder slot zero, and the last stage keeps
        // only the remainder bits above the mixed ones
        localparam REM_ZERO = SKIP;
        localparam REM_LOW = (stage == STAGES - 1) ? MIXED_W : REM_ZERO;

        wire [stage-1-SKIP:0] root = root_chain[(stage-1)*ROOT_W+:stage-SKIP];
        wire [REM_IN_W-1:0] rem;
        // the last stage reads r*V above bit 0 only
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SCALED_IN_W-1:0] scaled;
        /* verilator lint_on UNUSEDSIGNAL */
        wire too_big;

        reg [stage-1-SKIP:0] trial_root_reg;

        always @(posedge clk) begin
          trial_root_reg <= root;
        end

        // value bits above the remainder make the trial fail outright
        if (REM_IN_W + 3 < VAR_W) begin : g_wide
          assign too_big = |value[VAR_W-1:REM_IN_W+3];
        end else begin : g_narrow
          assign too_big = 1'b0;
        end

        // d is rem + ~a + ~b + 1 + (V mod 8 == 0), and the carry-save form
        // of the first three terms leaves bit 0 of the carry word free for
        // the one
        wire [MIXED_W-1:0] minuend = rem[MIXED_W-1:0];
        wire [MIXED_W-1:0] scaled_inverse = ~{
          {(MIXED_W - SCALED_IN_W + 1) {1'b0}}, scaled[SCALED_IN_W-1:1]
        };
        wire [MIXED_W-1:0] value_inverse = ~{{(MIXED_W - TERM_W) {1'b0}}, value[TERM_W+2:3]};
        wire [MIXED_W-1:0] partial_sum = minuend ^ scaled_inverse ^ value_inverse;
        wire [MIXED_W-1:0] partial_majority =
            (minuend & scaled_inverse) | (minuend & value_inverse) |
            (scaled_inverse & value_inverse);
        wire [MIXED_W:0] partial_carry = {partial_majority, 1'b1};
        wire exact = (value[2:0] == 3'd0);
        wire [SPLIT:0] low_total = {1'b0, partial_sum[SPLIT-1:0]} +
                                   {1'b0, partial_carry[SPLIT-1:0]} + {{SPLIT{1'b0}}, exact};

        // low part of the trial
        reg trial_allowed_reg;
        reg trial_low_carry_reg;
        reg [MIXED_W-1:SPLIT] trial_high_sum_reg;
        reg [MIXED_W:SPLIT] trial_high_carry_reg;

        always @(posedge clk) begin
          trial_allowed_reg    <= !too_big && (value != {VAR_W{1'b0}});
          trial_low_carry_reg  <= low_total[SPLIT];
          trial_high_sum_reg   <= partial_sum[MIXED_W-1:SPLIT];
          trial_high_carry_reg <= partial_carry[MIXED_W:SPLIT];
        end

        // high part and select
        // above the mixed bits the partial sum is the remainder and every
        // carry bit is set, and the last stage reads neither held input
        wire [HIGH_W-1:0] high_sum;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [REM_IN_W-1:0] rem_held;
        wire [SCALED_IN_W-1:0] scaled_held;
        /* verilator lint_on UNUSEDSIGNAL */

        wire [HIGH_W-1:0] high_total =
            high_sum + {{(DIFF_W - 1 - MIXED_W) {1'b1}}, trial_high_carry_reg} +
            {{(HIGH_W - 1) {1'b0}}, trial_low_carry_reg};
        wire take = trial_allowed_reg && !high_total[HIGH_W-1];

        reg [stage-SKIP:0] root_reg;

        always @(posedge clk) begin
          root_reg <= {trial_root_reg, take};
        end

        assign root_chain[stage*ROOT_W+:ROOT_W] = {
          {(ROOT_W - 1 - stage) {1'b0}}, {SKIP{1'b0}}, root_reg
        };

        // the third stage derives the remainder and r*V from r[31:30] and V
        if (stage == 2) begin : g_derive
          wire [1:0] top = {{SKIP{1'b0}}, root};
          wire [1:0] top_held = {{SKIP{1'b0}}, trial_root_reg};
          wire [1:0] left = 2'd2 - value[2:1] - {1'b0, value[0]};
          wire [1:0] left_held = 2'd2 - value_held[2:1] - {1'b0, value_held[0]};

          assign rem = top[1] ? 2'b00 : top[0] ? left : 2'b10;
          assign scaled = top[1] ? {value[1:0], 1'b0} : top[0] ? value[2:0] : 3'b000;
          assign rem_held = top_held[1] ? 2'b00 : top_held[0] ? left_held : 2'b10;
          assign scaled_held = top_held[1] ? {value_held[1:0], 1'b0} :
                               top_held[0] ? value_held[2:0] : 3'b000;
          assign high_sum = {2'b00, trial_high_sum_reg};
        end else begin : g_read
          reg [REM_IN_W-1:REM_LOW] trial_rem_reg;

          always @(posedge clk) begin
            trial_rem_reg <= rem[REM_IN_W-1:REM_LOW];
          end

          assign rem = {rem_chain[(stage-3)*REM_W+REM_ZERO+:REM_IN_W-REM_ZERO], {REM_ZERO{1'b0}}};
          assign scaled = scaled_chain[(stage-3)*SCALED_W+:SCALED_IN_W];

          if (MIXED_W < REM_IN_W) begin : g_top
            assign high_sum = {2'b00, trial_rem_reg[REM_IN_W-1:MIXED_W], trial_high_sum_reg};
          end else begin : g_flat
            assign high_sum = {2'b00, trial_high_sum_reg};
          end

          // the last stage needs only its result bit
          if (stage < STAGES - 1) begin : g_hold
            reg [SCALED_IN_W-1:0] trial_scaled_reg;

            always @(posedge clk) begin
              trial_scaled_reg <= scaled;
            end

            assign rem_held    = {trial_rem_reg, {REM_ZERO{1'b0}}};
            assign scaled_held = trial_scaled_reg;
          end else begin : g_drop
            assign rem_held    = {REM_IN_W{1'b0}};
            assign scaled_held = {SCALED_IN_W{1'b0}};
          end
        end

        if (stage < STAGES - 1) begin : g_carry
          // r*V + V*2^b in units of 2^b is 2*(r*V/2^(b+1) + V/2) + V[0]
          localparam SCALED_NEXT_TOP = (REM_W - 1 - BIT < SCALED_W) ? REM_W - 1 - BIT : SCALED_W - 1;
          localparam SCALED_OUT_W = SCALED_NEXT_TOP - BIT + 1;
          localparam STEP_W = SCALED_OUT_W - 1;
          localparam HALF_W = (STEP_W < VAR_W - 1) ? STEP_W : VAR_W - 1;

          reg  [ SPLIT-1:0] trial_low_reg;
          wire [STEP_W-1:0] step;

          always @(posedge clk) begin
            trial_low_reg <= low_total[SPLIT-1:0];
          end

          // the third stage adds its few bits of derived r*V in the second
          // cycle, and the others split the add at its middle
          if (stage == 2) begin : g_whole
            assign step = {{(STEP_W - SCALED_IN_W) {1'b0}}, scaled_held} +
                          {{(STEP_W - HALF_W) {1'b0}}, value_held[HALF_W:1]};
          end else begin : g_split
            localparam STEP_SPLIT = STEP_W / 2;

            wire [STEP_SPLIT:0] step_low = {1'b0, scaled[STEP_SPLIT-1:0]} +
                                           {1'b0, value[STEP_SPLIT:1]};

            reg [STEP_SPLIT-1:0] trial_step_low_reg;
            reg trial_step_carry_reg;

            always @(posedge clk) begin
              trial_step_low_reg   <= step_low[STEP_SPLIT-1:0];
              trial_step_carry_reg <= step_low[STEP_SPLIT];
            end

            wire [STEP_W-STEP_SPLIT-1:0] step_high =
                {{(STEP_W - SCALED_IN_W) {1'b0}}, scaled_held[SCALED_IN_W-1:STEP_SPLIT]} +
                {{(STEP_W - HALF_W) {1'b0}}, value_held[HALF_W:STEP_SPLIT+1]} +
                {{(STEP_W - STEP_SPLIT - 1) {1'b0}}, trial_step_carry_reg};

            assign step = {step_high, trial_step_low_reg};
          end

          // the trial keeps -V mod 8 below d, and its bit 0 is bit 0 of r*V
          wire [REM_IN_W-1:0] difference = {high_total[REM_IN_W-SPLIT-1:0], trial_low_reg};
          wire [1:0] value_negated = 2'd0 - value_held[2:1] - {1'b0, value_held[0]};
          /* verilator lint_off UNUSEDSIGNAL */
          wire [REM_IN_W+1:0] rem_taken = {difference, value_negated};
          wire [REM_IN_W+1:0] rem_kept = {rem_held, scaled_held[0], 1'b0};
          /* verilator lint_on UNUSEDSIGNAL */

          reg [REM_IN_W+1:REM_ZERO] rem_reg;
          reg [SCALED_OUT_W-1:0] scaled_reg;

          always @(posedge clk) begin
            if (take) begin
              rem_reg    <= rem_taken[REM_IN_W+1:REM_ZERO];
              scaled_reg <= {step, value_held[0]};
            end else begin
              rem_reg    <= rem_kept[REM_IN_W+1:REM_ZERO];
              scaled_reg <= {{(SCALED_OUT_W - SCALED_IN_W - 1) {1'b0}}, scaled_held, 1'b0};
            end
          end

          assign rem_chain[(stage-2)*REM_W+:REM_W] = {
            {(REM_W - REM_IN_W - 2) {1'b0}}, rem_reg, {REM_ZERO{1'b0}}
          };
          assign scaled_chain[(stage-2)*SCALED_W+:SCALED_W] = {
            {(SCALED_W - SCALED_OUT_W) {1'b0}}, scaled_reg
          };
        end
      end
    end
  endgenerate

  assign out_valid = rst_n && valid_chain[STAGES];
  assign out_root  = root_chain[(STAGES-1)*ROOT_W+:ROOT_W];
  assign out_tag   = tag_chain[STAGES*TAG_W+:TAG_W];

endmodule
