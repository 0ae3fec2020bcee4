module smn_recip (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        in_valid,
    input  wire [16:0] in_sum,
    output wire        out_valid,
    output wire [24:0] out_recip
);

  // floor(2^24 / sum) by restoring long division, two quotient bits per stage
  localparam SUM_W = 17;
  localparam QUO_W = 25;
  localparam STAGES = (QUO_W + 1) / 2;

  function [SUM_W:0] divide_step;
    input [SUM_W-1:0] remainder;
    input dividend_bit;
    input [SUM_W-1:0] divisor;
    reg [SUM_W:0] shifted;
    reg [SUM_W:0] trial;
    begin
      shifted = {remainder, dividend_bit};
      trial   = shifted - {1'b0, divisor};
      if (!trial[SUM_W]) begin
        divide_step = {1'b1, trial[SUM_W-1:0]};
      end else begin
        divide_step = {1'b0, shifted[SUM_W-1:0]};
      end
    end
  endfunction

  wire [            STAGES:0] valid_at;
  wire [(STAGES+1)*SUM_W-1:0] divisor_at;
  wire [    STAGES*SUM_W-1:0] remainder_at;
  wire [(STAGES+1)*QUO_W-1:0] quotient_at;

  assign valid_at[0]             = in_valid;
  assign divisor_at[SUM_W-1:0]   = in_sum;
  assign remainder_at[SUM_W-1:0] = {SUM_W{1'b0}};
  assign quotient_at[QUO_W-1:0]  = {QUO_W{1'b0}};

  genvar stage;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam HIGH_BIT = QUO_W - 1 - 2 * stage;

      wire [SUM_W-1:0] divisor = divisor_at[stage*SUM_W+:SUM_W];
      wire [SUM_W-1:0] remainder = remainder_at[stage*SUM_W+:SUM_W];
      // the bits shifted out at the top are still zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QUO_W-1:0] quotient = quotient_at[stage*QUO_W+:QUO_W];
      /* verilator lint_on UNUSEDSIGNAL */

      // the dividend 2^24 has its only set bit in the first step
      wire [SUM_W:0] high_step = divide_step(remainder, HIGH_BIT == QUO_W - 1, divisor);

      reg valid_reg;
      reg [SUM_W-1:0] divisor_reg;
      reg [QUO_W-1:0] quotient_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_at[stage];
        end
      end

      if (HIGH_BIT > 0) begin : g_pair
        wire [  SUM_W:0] low_step = divide_step(high_step[SUM_W-1:0], 1'b0, divisor);
        reg  [SUM_W-1:0] remainder_reg;

        always @(posedge clk) begin
          divisor_reg   <= divisor;
          remainder_reg <= low_step[SUM_W-1:0];
          quotient_reg  <= {quotient[QUO_W-3:0], high_step[SUM_W], low_step[SUM_W]};
        end

        assign remainder_at[(stage+1)*SUM_W+:SUM_W] = remainder_reg;
      end else begin : g_single
        // the last remainder is not needed
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SUM_W-1:0] remainder_left = high_step[SUM_W-1:0];
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          divisor_reg  <= divisor;
          quotient_reg <= {quotient[QUO_W-2:0], high_step[SUM_W]};
        end
      end

      assign valid_at[stage+1]                   = valid_reg;
      assign divisor_at[(stage+1)*SUM_W+:SUM_W]  = divisor_reg;
      assign quotient_at[(stage+1)*QUO_W+:QUO_W] = quotient_reg;
    end
  endgenerate

  wire [SUM_W-1:0] divisor_out = divisor_at[STAGES*SUM_W+:SUM_W];

  assign out_valid = rst_n && valid_at[STAGES];
  assign out_recip = (divisor_out == {SUM_W{1'b0}}) ? {QUO_W{1'b0}} :
                     quotient_at[STAGES*QUO_W+:QUO_W];

endmodule
