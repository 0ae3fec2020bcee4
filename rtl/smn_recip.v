module smn_recip (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        in_valid,
    input  wire [16:0] in_sum,
    output wire        out_valid,
    output wire [24:0] out_recip
);

  // floor(2^24 / sum) by restoring long division in radix 4, one quotient
  // digit per stage
  // the three trial subtractions of a digit run side by side, so a stage
  // holds one subtraction and a choice
  // three times the divisor is formed at the input and travels down the
  // pipeline
  localparam SUM_W = 17;
  localparam QUO_W = 25;
  localparam STAGES = (QUO_W + 1) / 2;
  localparam DIGITS = STAGES - 1;
  localparam TRIPLE_W = SUM_W + 2;
  localparam TRIAL_W = SUM_W + 3;

  // bit 0 of three times the divisor is bit 0 of the divisor, so only the
  // bits above it travel, and they are d + d/2 rounded down
  localparam HIGH_W = TRIPLE_W - 1;

  wire [STAGES:0] valid_at;
  wire [(STAGES+1)*SUM_W-1:0] divisor_at;
  wire [DIGITS*HIGH_W-1:0] triple_high_at;
  wire [STAGES*SUM_W-1:0] remainder_at;
  wire [(STAGES+1)*QUO_W-1:0] quotient_at;

  assign valid_at[0]                = in_valid;
  assign divisor_at[SUM_W-1:0]      = in_sum;
  assign triple_high_at[HIGH_W-1:0] = {1'b0, in_sum} + {2'b00, in_sum[SUM_W-1:1]};
  assign remainder_at[SUM_W-1:0]    = {SUM_W{1'b0}};
  assign quotient_at[QUO_W-1:0]     = {QUO_W{1'b0}};

  genvar stage;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      // a digit stage leaves two more quotient bits, and its remainder stays
      // below 2^(2*stage + 2), since none exceeds four times the one before
      localparam QUO_KEPT = (stage < DIGITS) ? 2 * stage + 2 : QUO_W;
      localparam REM_KEPT = (2 * stage + 2 < SUM_W) ? 2 * stage + 2 : SUM_W;

      wire [SUM_W-1:0] divisor = divisor_at[stage*SUM_W+:SUM_W];
      wire [SUM_W-1:0] remainder = remainder_at[stage*SUM_W+:SUM_W];
      // the bits shifted out at the top are still zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QUO_W-1:0] quotient = quotient_at[stage*QUO_W+:QUO_W];
      wire [QUO_W-1:0] quotient_next;
      /* verilator lint_on UNUSEDSIGNAL */

      reg valid_reg;
      reg [SUM_W-1:0] divisor_reg;
      reg [QUO_KEPT-1:0] quotient_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_at[stage];
        end
      end

      always @(posedge clk) begin
        divisor_reg  <= divisor;
        quotient_reg <= quotient_next[QUO_KEPT-1:0];
      end

      if (stage < DIGITS) begin : g_digit
        wire [HIGH_W-1:0] triple_high = triple_high_at[stage*HIGH_W+:HIGH_W];
        wire [TRIPLE_W-1:0] triple = {triple_high, divisor[0]};

        // the dividend 2^24 has its only set bit in the first digit
        wire [TRIAL_W-1:0] shifted = (stage == 0) ? {{(TRIAL_W - 2) {1'b0}}, 2'b10} :
                                                    {1'b0, remainder, 2'b00};
        wire [TRIAL_W-1:0] once = shifted - {3'b000, divisor};
        wire [TRIAL_W-1:0] twice = shifted - {2'b00, divisor, 1'b0};
        wire [TRIAL_W-1:0] thrice = shifted - {1'b0, triple};
        wire fits_once = !once[TRIAL_W-1];
        wire fits_twice = !twice[TRIAL_W-1];
        wire fits_thrice = !thrice[TRIAL_W-1];

        // a remainder below the divisor needs only its low bits
        /* verilator lint_off UNUSEDSIGNAL */
        wire [TRIAL_W-1:0] left = fits_thrice ? thrice : fits_twice ? twice :
                                  fits_once ? once : shifted;
        /* verilator lint_on UNUSEDSIGNAL */

        assign quotient_next = {
          quotient[QUO_W-3:0], fits_twice, fits_thrice || (fits_once && !fits_twice)
        };

        // the first remainder is 0 or 2, so only its bit 1 is kept
        if (stage == 0) begin : g_first
          reg remainder_reg;

          always @(posedge clk) begin
            remainder_reg <= left[1];
          end

          assign remainder_at[SUM_W+:SUM_W] = {{(SUM_W - 2) {1'b0}}, remainder_reg, 1'b0};
        end else begin : g_next
          reg [REM_KEPT-1:0] remainder_reg;

          always @(posedge clk) begin
            remainder_reg <= left[REM_KEPT-1:0];
          end

          assign remainder_at[(stage+1)*SUM_W+:SUM_W] = {
            {(SUM_W - REM_KEPT) {1'b0}}, remainder_reg
          };
        end

        if (stage < DIGITS - 1) begin : g_triple
          reg [HIGH_W-1:0] triple_high_reg;

          always @(posedge clk) begin
            triple_high_reg <= triple_high;
          end

          assign triple_high_at[(stage+1)*HIGH_W+:HIGH_W] = triple_high_reg;
        end
      end else begin : g_last
        wire [SUM_W+1:0] shifted = {1'b0, remainder, 1'b0};
        wire [SUM_W+1:0] once = shifted - {2'b00, divisor};

        assign quotient_next = {quotient[QUO_W-2:0], !once[SUM_W+1]};
      end

      assign valid_at[stage+1]                   = valid_reg;
      assign divisor_at[(stage+1)*SUM_W+:SUM_W]  = divisor_reg;
      assign quotient_at[(stage+1)*QUO_W+:QUO_W] = {{(QUO_W - QUO_KEPT) {1'b0}}, quotient_reg};
    end
  endgenerate

  wire [SUM_W-1:0] divisor_out = divisor_at[STAGES*SUM_W+:SUM_W];

  assign out_valid = rst_n && valid_at[STAGES];
  assign out_recip = (divisor_out == {SUM_W{1'b0}}) ? {QUO_W{1'b0}} :
                     quotient_at[STAGES*QUO_W+:QUO_W];

endmodule
