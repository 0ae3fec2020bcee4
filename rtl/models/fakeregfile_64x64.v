`begin_keywords "1800-2017"
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire        ren_in,
    input  wire        wen_in,
    output reg  [63:0] rdata_out,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam WORDS = 64;
  localparam BITS = 64;

  reg [BITS-1:0] mem[0:WORDS-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the word written at the same edge returns the old contents
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // testbench access, called through svSetScope on this instance
  export "DPI-C" function smn_rf_flip;
  export "DPI-C" function smn_rf_peek;
  export "DPI-C" function smn_rf_fill;

  function automatic void smn_rf_flip(input int word, input int bit_index);
    reg [BITS-1:0] value;
    value = mem[word];
    value[bit_index] = ~value[bit_index];
    mem[word] = value;
  endfunction

  function automatic int smn_rf_peek(input int word, input int part);
    reg [BITS-1:0] value;
    value = mem[word];
    return value[part*32+:32];
  endfunction

  function automatic void smn_rf_fill(input int seed);
    reg [31:0] state;
    reg [63:0] value;
    state = (seed == 0) ? 32'h2545_f491 : seed;
    for (int word = 0; word < WORDS; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      value[31:0] = state;
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      value[63:32] = state;
      mem[word] = value;
    end
  endfunction

endmodule
`end_keywords
