`include "smn_defs.vh"

module smn_tile_loader #(
    parameter NUM_PE   = 32,
    parameter PE_MULTS = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // abort is the engine-wide port name, also a C library symbol in the simulation model
    // verilator lint_off SYMRSVDWORD
    input  wire                         abort,
    // verilator lint_on SYMRSVDWORD
    output wire                         idle,
    input  wire                         start,
    input  wire [      `SMN_MODE_W-1:0] start_mode,
    input  wire [     `SMN_SPAD_AW-1:2] start_w_addr,
    input  wire [                 15:2] start_w_pitch,
    input  wire                         start_bias_en,
    input  wire [     `SMN_SPAD_AW-1:2] start_bias_addr,
    input  wire [                  5:0] start_k_valid,
    input  wire [                  5:0] start_n_valid,
    // held by the array from the start of the command
    input  wire [      `SMN_MODE_W-1:0] mode,
    input  wire [                  5:0] k_valid,
    output wire                         loaded,
    output wire [NUM_PE*PE_MULTS*4-1:0] tile,
    output wire [        NUM_PE*32-1:0] bias,
    output wire                         tld_req_valid,
    input  wire                         tld_req_ready,
    output wire [     `SMN_SPAD_AW-1:0] tld_req_addr,
    output wire                         tld_req_wide,
    output wire [                  7:0] tld_req_lanes,
    input  wire                         tld_rsp_valid,
    // small builds leave the top of the window unused
    // verilator lint_off UNUSEDSIGNAL
    input  wire [    2*`SMN_AXI_DW-1:0] tld_rsp_data
    // verilator lint_on UNUSEDSIGNAL
);

  localparam HALF = PE_MULTS / 2;
  localparam SAW = `SMN_SPAD_AW;
  // the tile takes one response per cycle, so only the count bounds the reads
  localparam FLIGHT = 16;
  localparam FLIGHT_W = 5;
  localparam WIDE_BYTES = 2 * `SMN_BEAT_BYTES;
  localparam NARROW_W = 8 * `SMN_BEAT_BYTES;
  localparam TILE_BYTES = NUM_PE * PE_MULTS / 2;
  localparam TILE_READS = TILE_BYTES > WIDE_BYTES ? TILE_BYTES / WIDE_BYTES : 1;
  localparam TILE_WIDE = TILE_BYTES > `SMN_BEAT_BYTES;
  localparam NIBBLES_PER_READ = 2 * WIDE_BYTES;
  localparam BIAS_BYTES = NUM_PE * 4;
  localparam BIAS_READS = BIAS_BYTES > WIDE_BYTES ? BIAS_BYTES / WIDE_BYTES : 1;
  localparam BIAS_WIDE = BIAS_BYTES > `SMN_BEAT_BYTES;
  localparam BIASES_PER_READ = WIDE_BYTES / 4;
  // a row of NUM_PE bytes four bytes into a window needs the wide read
  localparam AV_WIDE = NUM_PE + 4 > `SMN_BEAT_BYTES;
  localparam WIDE_WORDS = WIDE_BYTES / 4;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] ELEMENTS = NUM_PE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LANES = HALF[COUNT_W-1:0];
  localparam WORD_SHIFT = 32;
  localparam TILE_BITS = NUM_PE * PE_MULTS * 4;
  localparam BIAS_BITS = NUM_PE * 32;
  localparam MULT_SHIFT = $clog2(PE_MULTS);
  localparam [5:0] HALF_BYTES = HALF[5:0];
  localparam [5:0] ROW_BYTES = NUM_PE[5:0];

  // command
  reg                     loading_reg;
  reg     [          5:0] n_valid_reg;
  reg     [         15:2] pitch_reg;
  reg     [      SAW-1:2] tile_addr_reg;
  reg     [      SAW-1:2] bias_addr_reg;
  reg     [  COUNT_W-1:0] tile_total_reg;
  reg                     bias_en_reg;
  reg     [  COUNT_W-1:0] tile_issued_reg;
  reg     [  COUNT_W-1:0] bias_issued_reg;
  reg     [    COUNT_W:0] received_reg;
  reg                     loaded_reg;

  // shadow tile and biases
  reg     [TILE_BITS-1:0] tile_reg;
  reg     [TILE_BITS-1:0] tile_mask;
  reg     [TILE_BITS-1:0] tile_data;
  reg     [BIAS_BITS-1:0] bias_reg;
  reg     [BIAS_BITS-1:0] bias_mask;
  reg     [BIAS_BITS-1:0] bias_data;
  integer                 element;
  integer                 mult;
  integer                 nibble;
  integer                 lane;
  integer                 high;

  // reads in flight, and the next read to be answered
  reg     [ FLIGHT_W-1:0] flight_count_reg;
  reg     [ FLIGHT_W-1:0] flight_dropped_reg;
  reg                     rsp_bias_reg;
  reg                     rsp_shift_reg;
  reg     [  COUNT_W-1:0] rsp_index_reg;

  wire                    mode_8x4;
  wire                    mode_qk;
  wire                    mode_av;
  wire    [  COUNT_W-1:0] start_tile_total;
  wire    [  COUNT_W-1:0] bias_total;
  wire    [  COUNT_W-1:0] clip_n;
  wire    [  COUNT_W-1:0] clip_k;
  wire                    tile_pending;
  wire                    bias_pending;
  wire                    handshake;
  wire    [      SAW-1:2] read_addr;
  wire                    flight_room;
  wire                    rsp_live;
  // small builds use only the low bytes of a shifted window
  // verilator lint_off UNUSEDSIGNAL
  wire    [ NARROW_W-1:0] rsp_shifted;
  // verilator lint_on UNUSEDSIGNAL
  wire                    done;
  wire    [         31:0] index_wide;
  wire    [         31:0] k_valid_wide;
  wire    [         31:0] n_valid_wide;
  wire    [          5:0] row_bytes;
  wire    [          6:0] row_end;
  wire    [          5:0] elements;
  wire    [         31:0] elements_wide;
  wire    [         31:0] tile_word_wide;
  wire    [         31:0] bias_element_wide;
  wire    [         31:0] row_end_wide;
  reg     [          7:0] read_lanes;
  integer                 word;
  integer                 first_nibble;

  assign mode_8x4 = mode == `SMN_MODE_8X4;
  assign mode_qk = mode == `SMN_MODE_QK;
  assign mode_av = mode == `SMN_MODE_AV;

  // read counts
  assign clip_n = start_n_valid > ELEMENTS ? ELEMENTS : start_n_valid;
  assign clip_k = start_k_valid > LANES ? LANES : start_k_valid;
  assign start_tile_total = start_mode == `SMN_MODE_QK ? clip_n :
                            start_mode == `SMN_MODE_AV ? clip_k :
                            TILE_READS[COUNT_W-1:0];

  // read issue
  assign tile_pending = tile_issued_reg != tile_total_reg;
  assign bias_total = bias_en_reg ? BIAS_READS[COUNT_W-1:0] : {COUNT_W{1'b0}};
  assign bias_pending = bias_issued_reg != bias_total;
  assign flight_room = flight_count_reg != FLIGHT[FLIGHT_W-1:0];
  assign tld_req_valid = loading_reg && !abort && flight_room && (tile_pending || bias_pending);
  assign handshake = tld_req_valid && tld_req_ready;
  assign read_addr = tile_pending ? tile_addr_reg : bias_addr_reg;
  assign tld_req_addr = {read_addr[SAW-1:3], 3'b000};
  assign tld_req_wide = tile_pending ? (mode_8x4 ? TILE_WIDE : mode_av ? AV_WIDE : 1'b0) : BIAS_WIDE;

  // lanes holding bytes of the step: a K or V row slice in QK and AV, the
  // valid elements and multipliers of a weight tile, the valid biases
  assign elements = n_valid_reg > ROW_BYTES ? ROW_BYTES : n_valid_reg;
  assign row_bytes = mode_qk ? (k_valid > HALF_BYTES ? HALF_BYTES : k_valid) : elements;
  assign row_end = {1'b0, row_bytes} + {4'd0, read_addr[2], 2'b00};

  assign elements_wide = {26'd0, elements};
  assign tile_word_wide = {{(29 - COUNT_W) {1'b0}}, tile_issued_reg, 3'b000};
  assign bias_element_wide = {{(28 - COUNT_W) {1'b0}}, bias_issued_reg, 4'b0000};
  assign row_end_wide = {25'd0, row_end};

  always @(*) begin
    for (word = 0; word < 8; word = word + 1) begin
      first_nibble = (tile_word_wide + word) * 16;
      if (!tile_pending) begin
        read_lanes[word] = (bias_element_wide + word * 2 < elements_wide) && (BIAS_WIDE || word < 4);
      end else if (mode_8x4) begin
        read_lanes[word] = ((first_nibble >> MULT_SHIFT) < elements_wide) &&
            ((first_nibble & (PE_MULTS - 1)) < k_valid_wide) && (TILE_WIDE || word < 4);
      end else begin
        read_lanes[word] = (row_bytes != 6'd0) && (row_end_wide > word * 8) &&
            ((mode_av && AV_WIDE) || word < 4);
      end
    end
  end

  assign tld_req_lanes = read_lanes;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      loading_reg     <= 1'b0;
      tile_total_reg  <= {COUNT_W{1'b0}};
      bias_en_reg     <= 1'b0;
      tile_issued_reg <= {COUNT_W{1'b0}};
      bias_issued_reg <= {COUNT_W{1'b0}};
      received_reg    <= {(COUNT_W + 1) {1'b0}};
      loaded_reg      <= 1'b0;
    end else begin
      loaded_reg <= done;
      if (start) begin
        loading_reg     <= 1'b1;
        tile_total_reg  <= start_tile_total;
        bias_en_reg     <= start_bias_en;
        tile_issued_reg <= {COUNT_W{1'b0}};
        bias_issued_reg <= {COUNT_W{1'b0}};
        received_reg    <= {(COUNT_W + 1) {1'b0}};
      end else begin
        if (done) begin
          loading_reg <= 1'b0;
        end
        if (handshake && tile_pending) begin
          tile_issued_reg <= tile_issued_reg + 1'b1;
        end
        if (handshake && !tile_pending) begin
          bias_issued_reg <= bias_issued_reg + 1'b1;
        end
        if (rsp_live) begin
          received_reg <= received_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      n_valid_reg   <= start_n_valid;
      pitch_reg     <= start_w_pitch;
      tile_addr_reg <= start_w_addr;
      bias_addr_reg <= start_bias_addr;
    end else if (handshake && tile_pending) begin
      tile_addr_reg <= tile_addr_reg + (mode_8x4 ? WIDE_WORDS[SAW-3:0] : {{(SAW - 16) {1'b0}}, pitch_reg});
    end else if (handshake) begin
      bias_addr_reg <= bias_addr_reg + WIDE_WORDS[SAW-3:0];
    end
  end

  // Responses return in request order with no fixed latency. An abort only
  // marks the reads in flight as dropped, because each of them still returns
  // once and must be counted out.
  always @(posedge clk) begin
    if (!rst_n) begin
      flight_count_reg   <= {FLIGHT_W{1'b0}};
      flight_dropped_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_count_reg <= flight_count_reg + {{(FLIGHT_W - 1) {1'b0}}, handshake}
                          - {{(FLIGHT_W - 1) {1'b0}}, tld_rsp_valid};
      if (abort) begin
        flight_dropped_reg <= flight_count_reg - {{(FLIGHT_W - 1) {1'b0}}, tld_rsp_valid};
      end else if (tld_rsp_valid && flight_dropped_reg != {FLIGHT_W{1'b0}}) begin
        flight_dropped_reg <= flight_dropped_reg - 1'b1;
      end
    end
  end

  assign rsp_live = tld_rsp_valid && flight_dropped_reg == {FLIGHT_W{1'b0}} && !abort;

  // the reads of a load are issued tiles first, so the next response follows
  // from the count of those answered, and a row read moves by the pitch
  always @(posedge clk) begin
    if (start) begin
      rsp_bias_reg  <= start_tile_total == {COUNT_W{1'b0}};
      rsp_shift_reg <= start_w_addr[2];
      rsp_index_reg <= {COUNT_W{1'b0}};
    end else if (rsp_live) begin
      if (!rsp_bias_reg && rsp_index_reg + 1'b1 == tile_total_reg) begin
        rsp_bias_reg  <= 1'b1;
        rsp_index_reg <= {COUNT_W{1'b0}};
      end else begin
        rsp_index_reg <= rsp_index_reg + 1'b1;
      end
      rsp_shift_reg <= rsp_shift_reg ^ (!mode_8x4 && pitch_reg[2]);
    end
  end

  assign index_wide = {{(32 - COUNT_W) {1'b0}}, rsp_index_reg};
  assign k_valid_wide = {26'd0, k_valid};
  assign n_valid_wide = {26'd0, n_valid_reg};
  assign rsp_shifted = rsp_shift_reg ? tld_rsp_data[WORD_SHIFT+:NARROW_W] : tld_rsp_data[NARROW_W-1:0];

  assign done = loading_reg && !start && !tile_pending && !bias_pending
                && received_reg + {{COUNT_W{1'b0}}, rsp_live}
                   == {1'b0, tile_total_reg} + {1'b0, bias_total};

  // shadow tile writes
  always @(*) begin
    tile_mask = {TILE_BITS{1'b0}};
    tile_data = {TILE_BITS{1'b0}};
    for (element = 0; element < NUM_PE; element = element + 1) begin
      for (mult = 0; mult < PE_MULTS; mult = mult + 1) begin
        nibble = element * PE_MULTS + mult;
        lane   = mult % HALF;
        high   = mult / HALF;
        if (mode_8x4) begin
          tile_mask[nibble*4+:4] = {4{index_wide == nibble / NIBBLES_PER_READ
                                      && element < n_valid_wide && mult < k_valid_wide}};
          tile_data[nibble*4+:4] = tld_rsp_data[(nibble%NIBBLES_PER_READ)*4+:4];
        end else if (mode_qk) begin
          tile_mask[nibble*4+:4] = {4{index_wide == element && lane < k_valid_wide}};
          tile_data[nibble*4+:4] = rsp_shifted[lane*8+high*4+:4];
        end else begin
          tile_mask[nibble*4+:4] = {4{index_wide == lane && element < n_valid_wide}};
          tile_data[nibble*4+:4] = rsp_shifted[element*8+high*4+:4];
        end
      end
    end
  end

  always @(*) begin
    for (element = 0; element < NUM_PE; element = element + 1) begin
      bias_mask[element*32+:32] = {32{index_wide == element / BIASES_PER_READ}};
      bias_data[element*32+:32] = tld_rsp_data[(element%BIASES_PER_READ)*32+:32];
    end
  end

  // cleared at the start, so that reads skipped for clipping leave zeros
  always @(posedge clk) begin
    if (start) begin
      tile_reg <= {TILE_BITS{1'b0}};
      bias_reg <= {BIAS_BITS{1'b0}};
    end else if (rsp_live && !rsp_bias_reg) begin
      tile_reg <= (tile_reg & ~tile_mask) | (tile_data & tile_mask);
    end else if (rsp_live) begin
      bias_reg <= (bias_reg & ~bias_mask) | (bias_data & bias_mask);
    end
  end

  assign tile   = tile_reg;
  assign bias   = bias_reg;
  assign loaded = loaded_reg;
  assign idle   = !loading_reg && !loaded_reg && flight_count_reg == {FLIGHT_W{1'b0}};

endmodule
