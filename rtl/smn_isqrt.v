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
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam BIT = ROOT_W - 1 - stage;

      wire [   VAR_W-1:0] value = value_chain[stage*VAR_W+:VAR_W];
      wire [   REM_W-1:0] rem = rem_chain[stage*REM_W+:REM_W];
      wire [SCALED_W-1:0] scaled = scaled_chain[stage*SCALED_W+:SCALED_W];
      wire [  ROOT_W-1:0] root = root_chain[stage*ROOT_W+:ROOT_W];

      // (r + 2^b)^2 V = r^2 V + 2^(b+1) r V + 2^(2b) V
      wire [   REM_W-1:0] scaled_term = {{(REM_W - SCALED_W) {1'b0}}, scaled} << (BIT + 1);
      wire [   REM_W-1:0] value_term = {{(REM_W - VAR_W) {1'b0}}, value} << (2 * BIT);
      wire [ TRIAL_W-1:0] trial = {2'b00, rem} - {2'b00, scaled_term} - {2'b00, value_term};
      wire                too_big;

      // value bits shifted past the remainder make the trial fail outright
      if (2 * BIT + VAR_W > REM_W) begin : g_wide
        assign too_big = |value[VAR_W-1:REM_W-2*BIT];
      end else begin : g_narrow
        assign too_big = 1'b0;
      end

      wire              take = !too_big && !trial[TRIAL_W-1] && (value != {VAR_W{1'b0}});

      reg               valid_reg;
      reg  [ROOT_W-1:0] root_reg;
      reg  [ TAG_W-1:0] tag_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_chain[stage];
        end
      end

      always @(posedge clk) begin
        tag_reg  <= tag_chain[stage*TAG_W+:TAG_W];
        root_reg <= take ? root | ({{(ROOT_W - 1) {1'b0}}, 1'b1} << BIT) : root;
      end

      assign valid_chain[stage+1]                 = valid_reg;
      assign root_chain[(stage+1)*ROOT_W+:ROOT_W] = root_reg;
      assign tag_chain[(stage+1)*TAG_W+:TAG_W]    = tag_reg;

      // the last stage needs only its result bit
      if (stage < STAGES - 1) begin : g_carry
        reg [VAR_W-1:0] value_reg;
        reg [REM_W-1:0] rem_reg;
        reg [SCALED_W-1:0] scaled_reg;

        always @(posedge clk) begin
          value_reg <= value;
          if (take) begin
            rem_reg <= trial[REM_W-1:0];
            scaled_reg <= scaled + ({{(SCALED_W - VAR_W) {1'b0}}, value} << BIT);
          end else begin
            rem_reg <= rem;
            scaled_reg <= scaled;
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
