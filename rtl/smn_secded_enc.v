`include "smn_defs.vh"

module smn_secded_enc (
    input  wire [`SMN_SPAD_WORD_W-1:0] data,
    output wire [`SMN_SPAD_CODE_W-1:0] code
);

  localparam DATA_W = `SMN_SPAD_WORD_W;
  localparam CHECK_W = `SMN_SPAD_CHECK_W;

  // hsiao (72,64) columns: data bit i has syndrome COLUMNS[8i+:8], 56 of
  // weight three and 8 of weight five, so every check bit covers 26 data bits
  localparam [DATA_W*CHECK_W-1:0] COLUMNS =
      512'h8fc7e3f1f87c3e1f_e0d0b070c8a86898_5838c4a464945434_8c4c2c1cc2a26292_52328a4a2a1a8646_26160ec1a1619151_3189492919854525_150d834323130b07;

  wire [CHECK_W-1:0] check;

  genvar row;
  genvar column;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      wire [DATA_W-1:0] mask;

      for (column = 0; column < DATA_W; column = column + 1) begin : g_mask
        assign mask[column] = COLUMNS[column*CHECK_W+row];
      end

      assign check[row] = ^(data & mask);
    end
  endgenerate

  assign code = {check, data};

endmodule
