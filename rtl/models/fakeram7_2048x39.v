`begin_keywords "1800-2017"
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam WORDS = 2048;
  localparam BITS = 39;

  reg [BITS-1:0] mem[0:WORDS-1];

  // rd_out holds its value on a write or an idle cycle
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // testbench access, called through svSetScope on this instance
  export "DPI-C" function smn_sram_flip;
  export "DPI-C" function smn_sram_peek;
  export "DPI-C" function smn_sram_fill;

  function automatic void smn_sram_flip(input int word, input int bit_index);
    reg [BITS-1:0] value;
    value = mem[word];
    value[bit_index] = ~value[bit_index];
    mem[word] = value;
  endfunction

  function automatic int smn_sram_peek(input int word, input int part);
    reg [63:0] value;
    value = {25'd0, mem[word]};
    return value[part*32+:32];
  endfunction

  // xorshift32, so one seed gives the same contents in every simulator
  function automatic void smn_sram_fill(input int seed);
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
      mem[word] = value[BITS-1:0];
    end
  endfunction

endmodule
`end_keywords
