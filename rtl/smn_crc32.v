`include "smn_defs.vh"

module smn_crc32 (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire                   in_first,
    input  wire                   in_last,
    input  wire [`SMN_AXI_DW-1:0] in_data,
    output wire                   out_valid,
    output wire                   out_last,
    output wire [           31:0] out_crc
);

  localparam DW = `SMN_AXI_DW;
  localparam [31:0] POLY = 32'hedb8_8320;
  localparam [31:0] INIT = 32'hffff_ffff;

  reg         data_valid_reg;
  reg         data_first_reg;
  reg         data_last_reg;
  reg  [31:0] data_term_reg;
  reg         crc_valid_reg;
  reg         crc_last_reg;
  reg  [31:0] crc_reg;

  wire [31:0] state_term;

  // reflected crc with bus bit 0 first, the data and state terms are linear and are
  // formed in separate stages as balanced xor trees over constant masks
  function [31:0] shift_zero;
    input [31:0] value;
    begin
      shift_zero = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
    end
  endfunction

  function [DW-1:0] data_mask;
    input [4:0] row;
    integer bit_index;
    reg [31:0] value;
    begin
      value = POLY;
      for (bit_index = DW - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        data_mask[bit_index] = value[row];
        value = shift_zero(value);
      end
    end
  endfunction

  function [31:0] state_mask;
    input [4:0] row;
    integer state_bit;
    integer step;
    reg [31:0] value;
    begin
      for (state_bit = 0; state_bit < 32; state_bit = state_bit + 1) begin
        value = 32'd1 << state_bit;
        for (step = 0; step < DW; step = step + 1) begin
          value = shift_zero(value);
        end
        state_mask[state_bit] = value[row];
      end
    end
  endfunction

  wire [31:0] data_term;
  wire [31:0] state_in;

  assign state_in = data_first_reg ? INIT : crc_reg;

  genvar row;
  generate
    for (row = 0; row < 32; row = row + 1) begin : g_row
      localparam [DW-1:0] DATA_MASK = data_mask(row[4:0]);
      localparam [31:0] STATE_MASK = state_mask(row[4:0]);

      assign data_term[row]  = ^(in_data & DATA_MASK);
      assign state_term[row] = ^(state_in & STATE_MASK);
    end
  endgenerate

  // data term
  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      data_first_reg <= in_first;
      data_last_reg  <= in_last;
      data_term_reg  <= data_term;
    end
  end

  // state update

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_valid_reg <= 1'b0;
      crc_last_reg  <= 1'b0;
    end else begin
      crc_valid_reg <= data_valid_reg;
      crc_last_reg  <= data_valid_reg && data_last_reg;
    end
  end

  always @(posedge clk) begin
    if (data_valid_reg) begin
      crc_reg <= state_term ^ data_term_reg;
    end
  end

  assign out_valid = crc_valid_reg;
  assign out_last  = crc_last_reg;
  assign out_crc   = ~crc_reg;

endmodule
