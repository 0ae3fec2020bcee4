`include "smn_defs.vh"

module smn_secded_dec (
    input  wire [`SMN_SPAD_CODE_W-1:0] code,
    output wire [`SMN_SPAD_WORD_W-1:0] data,
    output wire                        err_single,
    output wire                        err_double
);

  localparam DATA_W = `SMN_SPAD_WORD_W;
  localparam CHECK_W = `SMN_SPAD_CHECK_W;
  localparam [DATA_W*CHECK_W-1:0] COLUMNS =
      512'h8fc7e3f1f87c3e1f_e0d0b070c8a86898_5838c4a464945434_8c4c2c1cc2a26292_52328a4a2a1a8646_26160ec1a1619151_3189492919854525_150d834323130b07;

  wire [CHECK_W-1:0] syndrome;
  wire [ DATA_W-1:0] flip;
  wire               check_bit_error;
  wire               correctable;

  // syndrome
  genvar row;
  genvar column;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_syndrome
      wire [DATA_W-1:0] mask;

      for (column = 0; column < DATA_W; column = column + 1) begin : g_mask
        assign mask[column] = COLUMNS[column*CHECK_W+row];
      end

      assign syndrome[row] = (^(code[DATA_W-1:0] & mask)) ^ code[DATA_W+row];
    end

    for (column = 0; column < DATA_W; column = column + 1) begin : g_flip
      assign flip[column] = (syndrome == COLUMNS[column*CHECK_W+:CHECK_W]);
    end
  endgenerate

  // a one-hot syndrome is an error in a check bit, which leaves the data alone
  assign check_bit_error = (syndrome != {CHECK_W{1'b0}}) &&
      ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}});
  assign correctable = (^syndrome) && ((|flip) || check_bit_error);

  assign data = code[DATA_W-1:0] ^ flip;
  assign err_single = correctable;
  assign err_double = (syndrome != {CHECK_W{1'b0}}) && !correctable;

endmodule
