`include "smn_defs.vh"

module smn_act_stream #(
    parameter PE_MULTS = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // abort is the engine-wide port name, also a C library symbol in the simulation model
    // verilator lint_off SYMRSVDWORD
    input  wire                     abort,
    // verilator lint_on SYMRSVDWORD
    output wire                     idle,
    input  wire                     start,
    input  wire [ `SMN_SPAD_AW-1:2] start_x_addr,
    input  wire [             15:2] start_x_pitch,
    // held by the array from the start of the command
    input  wire [  `SMN_MODE_W-1:0] wait_mode,
    input  wire [`SMN_PSUM_ROW_W:0] wait_rows,
    input  wire [`SMN_PSUM_ROW_W:0] wait_rows_valid,
    input  wire [              5:0] wait_k_valid,
    output wire                     head_ready,
    input  wire                     pop,
    output wire [   PE_MULTS*8-1:0] head_act,
    output wire                     head_signed,
    output wire                     head_wide,
    output wire                     str_req_valid,
    input  wire                     str_req_ready,
    output wire [ `SMN_SPAD_AW-1:0] str_req_addr,
    output wire [              3:0] str_req_lanes,
    input  wire                     str_rsp_valid,
    // small builds leave the top of the window unused
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  `SMN_AXI_DW-1:0] str_rsp_data
    // verilator lint_on UNUSEDSIGNAL
);

  localparam HALF = PE_MULTS / 2;
  localparam SAW = `SMN_SPAD_AW;
  localparam ROW_W = `SMN_PSUM_ROW_W + 1;
  localparam WORD_SHIFT = 32;
  localparam [5:0] HALF_BYTES = HALF[5:0];
  localparam [5:0] FULL_BYTES = PE_MULTS[5:0];
  // an entry keeps only the bytes a row can use
  localparam ENTRY_W = PE_MULTS * 8 > HALF * 8 + WORD_SHIFT ? PE_MULTS * 8 : HALF * 8 + WORD_SHIFT;
  // Every read reserves its entry, and a row holds it for two cycles past its
  // response, so LAT + 3 reads in flight at one per cycle need LAT + 5 entries.
  localparam DEPTH = `SMN_SPAD_RD_LAT + 5;
  localparam PTR_W = $clog2(DEPTH);
  localparam [PTR_W-1:0] LAST = DEPTH - 1;
  // tags of the reads in flight, kept through an abort that clears the buffer
  localparam TAGS = 16;
  localparam TAG_W = 4;

  // command waiting for the fetch side
  reg                             wait_valid_reg;
  reg     [              SAW-1:2] wait_addr_reg;
  reg     [                 15:2] wait_pitch_reg;

  // command being fetched
  reg                             fetch_valid_reg;
  reg     [      `SMN_MODE_W-1:0] fetch_mode_reg;
  reg     [              SAW-1:2] fetch_addr_reg;
  reg     [                 15:2] fetch_pitch_reg;
  reg     [            ROW_W-1:0] fetch_row_reg;
  reg     [            ROW_W-1:0] fetch_rows_reg;
  reg     [            ROW_W-1:0] fetch_rows_valid_reg;
  reg     [                  5:0] fetch_k_valid_reg;

  // row buffer, an entry is reserved when its read is issued
  reg     [            PTR_W-1:0] write_ptr_reg;
  reg     [            DEPTH-1:0] head_select_reg;
  reg     [              PTR_W:0] used_reg;
  reg     [            DEPTH-1:0] ready_reg;
  reg     [            DEPTH-1:0] zero_reg;
  reg     [            DEPTH-1:0] shift_reg;
  reg     [DEPTH*`SMN_MODE_W-1:0] mode_reg;
  reg     [          DEPTH*6-1:0] k_valid_reg;
  reg     [    DEPTH*ENTRY_W-1:0] data_reg;

  // reads in flight, in request order
  reg     [       TAGS*PTR_W-1:0] tag_slot_reg;
  reg     [            TAG_W-1:0] tag_write_reg;
  reg     [            TAG_W-1:0] tag_read_reg;
  reg     [              TAG_W:0] tag_count_reg;
  reg     [              TAG_W:0] tag_dropped_reg;

  wire                            room;
  wire                            tag_room;
  wire                            row_read;
  wire                            allocate;
  wire                            handshake;
  wire                            fetch_last;
  wire                            fetch_load;
  wire                            rsp_live;
  wire    [            PTR_W-1:0] rsp_slot;
  wire    [            DEPTH-1:0] filled;
  reg     [          ENTRY_W-1:0] head_data;
  reg     [      `SMN_MODE_W-1:0] head_mode;
  reg     [                  5:0] head_k_valid;
  reg                             head_shift;
  reg                             head_zero;
  reg                             head_filled;
  integer                         entry;
  wire    [           HALF*8-1:0] head_shifted;
  wire                            fetch_wide;
  wire    [                  5:0] row_bytes;
  wire    [                  6:0] row_end;

  // fetch side
  assign room = used_reg != DEPTH[PTR_W:0];
  assign tag_room = tag_count_reg != TAGS[TAG_W:0];
  assign row_read = fetch_row_reg < fetch_rows_valid_reg;
  assign str_req_valid = fetch_valid_reg && room && tag_room && row_read && !abort;
  assign str_req_addr = {fetch_addr_reg[SAW-1:3], 3'b000};
  assign handshake = str_req_valid && str_req_ready;

  // lanes holding the bytes of the row
  assign fetch_wide = fetch_mode_reg != `SMN_MODE_8X4;
  assign row_bytes = (fetch_wide && fetch_k_valid_reg > HALF_BYTES) ? HALF_BYTES :
      (!fetch_wide && fetch_k_valid_reg > FULL_BYTES) ? FULL_BYTES : fetch_k_valid_reg;
  assign row_end = {1'b0, row_bytes} + {4'd0, fetch_wide && fetch_addr_reg[2], 2'b00};

  genvar word;
  generate
    for (word = 0; word < 4; word = word + 1) begin : g_word
      localparam [6:0] FIRST_BYTE = 8 * word;

      assign str_req_lanes[word] = (row_bytes != 6'd0) && (row_end > FIRST_BYTE);
    end
  endgenerate

  assign allocate   = handshake || (fetch_valid_reg && room && !row_read && !abort);
  assign fetch_last = fetch_row_reg == fetch_rows_reg - 1'b1;

  // the next command follows the last row of the current one with no gap
  assign fetch_load = wait_valid_reg && (!fetch_valid_reg || (allocate && fetch_last));

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      wait_valid_reg  <= 1'b0;
      fetch_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        wait_valid_reg <= 1'b1;
      end else if (fetch_load) begin
        wait_valid_reg <= 1'b0;
      end
      if (fetch_load) begin
        fetch_valid_reg <= 1'b1;
      end else if (allocate && fetch_last) begin
        fetch_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      wait_addr_reg  <= start_x_addr;
      wait_pitch_reg <= start_x_pitch;
    end
  end

  always @(posedge clk) begin
    if (fetch_load) begin
      fetch_mode_reg       <= wait_mode;
      fetch_addr_reg       <= wait_addr_reg;
      fetch_pitch_reg      <= wait_pitch_reg;
      fetch_row_reg        <= {ROW_W{1'b0}};
      fetch_rows_reg       <= wait_rows;
      fetch_rows_valid_reg <= wait_rows_valid;
      fetch_k_valid_reg    <= wait_k_valid;
    end else if (allocate) begin
      fetch_row_reg  <= fetch_row_reg + 1'b1;
      fetch_addr_reg <= fetch_addr_reg + {{(SAW - 16) {1'b0}}, fetch_pitch_reg};
    end
  end

  // buffer pointers
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      write_ptr_reg   <= {PTR_W{1'b0}};
      head_select_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      used_reg        <= {(PTR_W + 1) {1'b0}};
      ready_reg       <= {DEPTH{1'b0}};
    end else begin
      if (allocate) begin
        write_ptr_reg <= write_ptr_reg == LAST ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (pop) begin
        head_select_reg <= {head_select_reg[DEPTH-2:0], head_select_reg[DEPTH-1]};
      end
      used_reg <= used_reg + {{PTR_W{1'b0}}, allocate} - {{PTR_W{1'b0}}, pop};
      ready_reg <= (ready_reg
                    | ({{(DEPTH - 1) {1'b0}}, allocate && !row_read} << write_ptr_reg)
                    | filled)
                   & ~(head_select_reg & {DEPTH{pop}});
    end
  end

  // entry contents
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      localparam [PTR_W-1:0] SLOT = e;

      // a tag is unknown until its first read, so the slot is compared only with a response
      assign filled[e] = rsp_live && rsp_slot == SLOT;

      always @(posedge clk) begin
        if (allocate && write_ptr_reg == SLOT) begin
          zero_reg[e]                          <= !row_read;
          shift_reg[e]                         <= fetch_addr_reg[2];
          mode_reg[e*`SMN_MODE_W+:`SMN_MODE_W] <= fetch_mode_reg;
          k_valid_reg[e*6+:6]                  <= fetch_k_valid_reg;
        end
        if (filled[e]) begin
          data_reg[e*ENTRY_W+:ENTRY_W] <= str_rsp_data[ENTRY_W-1:0];
        end
      end
    end
  endgenerate

  // Responses are matched to their reads in order, whatever their latency.
  // An abort only marks the reads in flight as dropped, because each of them
  // still returns once and must be counted out.
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_write_reg   <= {TAG_W{1'b0}};
      tag_read_reg    <= {TAG_W{1'b0}};
      tag_count_reg   <= {(TAG_W + 1) {1'b0}};
      tag_dropped_reg <= {(TAG_W + 1) {1'b0}};
    end else begin
      if (handshake) begin
        tag_write_reg <= tag_write_reg + 1'b1;
      end
      if (str_rsp_valid) begin
        tag_read_reg <= tag_read_reg + 1'b1;
      end
      tag_count_reg <= tag_count_reg + {{TAG_W{1'b0}}, handshake} - {{TAG_W{1'b0}}, str_rsp_valid};
      if (abort) begin
        tag_dropped_reg <= tag_count_reg - {{TAG_W{1'b0}}, str_rsp_valid};
      end else if (str_rsp_valid && tag_dropped_reg != {(TAG_W + 1) {1'b0}}) begin
        tag_dropped_reg <= tag_dropped_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (handshake) begin
      tag_slot_reg[tag_write_reg*PTR_W+:PTR_W] <= write_ptr_reg;
    end
  end

  assign rsp_live = str_rsp_valid && tag_dropped_reg == {(TAG_W + 1) {1'b0}} && !abort;
  assign rsp_slot = tag_slot_reg[tag_read_reg*PTR_W+:PTR_W];

  // The read pointer is one-hot and the head is an and-or of the entries,
  // which keeps a pointer decode off the path into the array.
  always @(*) begin
    head_data    = {ENTRY_W{1'b0}};
    head_mode    = {`SMN_MODE_W{1'b0}};
    head_k_valid = 6'd0;
    head_shift   = 1'b0;
    head_zero    = 1'b0;
    head_filled  = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      head_data = head_data | (data_reg[entry*ENTRY_W+:ENTRY_W] & {ENTRY_W{head_select_reg[entry]}});
      head_mode = head_mode
                  | (mode_reg[entry*`SMN_MODE_W+:`SMN_MODE_W] & {`SMN_MODE_W{head_select_reg[entry]}});
      head_k_valid = head_k_valid | (k_valid_reg[entry*6+:6] & {6{head_select_reg[entry]}});
      head_shift = head_shift | (shift_reg[entry] && head_select_reg[entry]);
      head_zero = head_zero | (zero_reg[entry] && head_select_reg[entry]);
      head_filled = head_filled | (ready_reg[entry] && head_select_reg[entry]);
    end
  end

  // head row, duplicated onto both halves in the 8x8 modes
  assign head_ready = used_reg != {(PTR_W + 1) {1'b0}} && head_filled;
  assign head_shifted = head_shift ? head_data[WORD_SHIFT+:HALF*8] : head_data[HALF*8-1:0];
  assign head_wide = head_mode != `SMN_MODE_8X4;
  assign head_signed = head_mode != `SMN_MODE_AV;

  genvar m;
  generate
    for (m = 0; m < PE_MULTS; m = m + 1) begin : g_lane
      localparam [5:0] LANE = m;
      localparam integer PAIR_INDEX = m % HALF;
      localparam [5:0] PAIR = PAIR_INDEX[5:0];
      wire keep = !head_zero && (head_wide ? PAIR < head_k_valid : LANE < head_k_valid);
      assign head_act[m*8+:8] = !keep ? 8'd0 :
                                head_wide ? head_shifted[(m%HALF)*8+:8] : head_data[m*8+:8];
    end
  endgenerate

  assign idle = !wait_valid_reg && !fetch_valid_reg && used_reg == {(PTR_W + 1) {1'b0}}
                && tag_count_reg == {(TAG_W + 1) {1'b0}};

endmodule
