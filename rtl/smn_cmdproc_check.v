`include "smn_defs.vh"

module smn_cmdproc_check #(
    parameter NUM_PE        = 32,
    parameter PE_MULTS      = 32,
    parameter SPAD_DEPTH    = 2048,
    parameter HAS_SOFTMAX   = 0,
    parameter HAS_LAYERNORM = 0
) (
    input  wire                        clk,
    input  wire                        run,
    input  wire [    `SMN_INSTR_W-1:0] instr_data,
    input  wire [      `SMN_SEQ_W-1:0] seq_len,
    input  wire [   `SMN_HIDDEN_W-1:0] hidden,
    input  wire [    `SMN_HEADS_W-1:0] heads,
    output wire                        done,
    output wire [     `SMN_KIND_W-1:0] kind,
    output wire                        bad,
    output wire                        unbuilt,
    output wire                        nofit,
    output wire [     `SMN_ROWS_W-1:0] rows,
    output wire [    `SMN_CHUNK_W-1:0] k_chunks,
    output wire [    `SMN_CHUNK_W-1:0] blocks,
    output wire [    `SMN_TOTAL_W-1:0] k_total,
    output wire [    `SMN_TOTAL_W-1:0] n_total,
    output wire [  `SMN_K_LINES_W-1:0] k_lines,
    output wire [`SMN_SUB_LINES_W-1:0] sub_lines,
    output wire [`SMN_SPAD_LINE_W-1:0] rd0_lo,
    output wire [`SMN_SPAD_LINE_W-1:0] rd0_hi,
    output wire [`SMN_SPAD_LINE_W-1:0] rd1_lo,
    output wire [`SMN_SPAD_LINE_W-1:0] rd1_hi,
    output wire [`SMN_SPAD_LINE_W-1:0] wr_lo,
    output wire [`SMN_SPAD_LINE_W-1:0] wr_hi,
    output wire [   `SMN_MEM_LO_W-1:0] mem_lo,
    output wire [ `SMN_MEM_LINE_W-1:0] mem_hi
);

  localparam [`SMN_KIND_W-1:0] KIND_LOAD = 4'd0;
  localparam [`SMN_KIND_W-1:0] KIND_STORE = 4'd1;
  localparam [`SMN_KIND_W-1:0] KIND_PARAM = 4'd2;
  localparam [`SMN_KIND_W-1:0] KIND_GEMM = 4'd3;
  localparam [`SMN_KIND_W-1:0] KIND_BOUNDARY = 4'd4;
  localparam [`SMN_KIND_W-1:0] KIND_END = 4'd5;
  localparam [`SMN_KIND_W-1:0] KIND_QK = 4'd6;
  localparam [`SMN_KIND_W-1:0] KIND_AV = 4'd7;
  localparam [`SMN_KIND_W-1:0] KIND_SOFTMAX = 4'd8;
  localparam [`SMN_KIND_W-1:0] KIND_LAYERNORM = 4'd9;

  localparam PE_SHIFT = $clog2(NUM_PE);
  localparam MULT_SHIFT = $clog2(PE_MULTS);
  localparam HALF_SHIFT = MULT_SHIFT - 1;
  localparam TILE_LINE_SHIFT = PE_SHIFT - 1;
  localparam BIAS_LINES = NUM_PE / 8;
  localparam integer HALF_ROUND_INT = PE_MULTS / 2 - 1;
  localparam integer PE_ROUND_INT = NUM_PE - 1;
  localparam [15:0] HALF_ROUND = HALF_ROUND_INT[15:0];
  localparam [15:0] PE_ROUND = PE_ROUND_INT[15:0];

  // instruction words
  wire [31:0] word[0:15];
  genvar w;
  generate
    for (w = 0; w < 16; w = w + 1) begin : g_word
      assign word[w] = instr_data[32*w+:32];
    end
  endgenerate

  wire    [ 7:0] opcode = word[0][7:0];
  wire    [ 7:0] flags = word[0][15:8];
  wire           word0_high = word[0][31:16] != 16'd0;
  wire           gelu_flag = flags[`SMN_FLAG_GELU];
  wire           residual_flag = flags[`SMN_FLAG_RESIDUAL];

  reg     [15:0] tail_zero;
  integer        idx;
  always @(*) begin
    tail_zero[15] = word[15] == 32'd0;
    for (idx = 14; idx >= 0; idx = idx - 1) begin
      tail_zero[idx] = tail_zero[idx+1] && (word[idx] == 32'd0);
    end
  end

  wire is_load = opcode == `SMN_OP_LOAD;
  wire is_store = opcode == `SMN_OP_STORE;
  wire is_param = opcode == `SMN_OP_LOAD_PARAM;
  wire is_gemm = opcode == `SMN_OP_GEMM;
  wire is_qk = opcode == `SMN_OP_QK;
  wire is_av = opcode == `SMN_OP_AV;
  wire is_softmax = opcode == `SMN_OP_SOFTMAX;
  wire is_layernorm = opcode == `SMN_OP_LAYERNORM;
  wire is_boundary = opcode == `SMN_OP_BOUNDARY;
  wire is_end = opcode == `SMN_OP_END;

  // row count of the compute steps
  wire [9:0] rows_field = word[`SMN_INSTR_ROWS_WORD][9:0];
  wire bad_rows = (word[`SMN_INSTR_ROWS_WORD][31:10] != 22'd0) || (rows_field > seq_len);
  wire [9:0] step_rows = (rows_field == 10'd0) ? seq_len : rows_field;
  wire [9:0] step_minus = step_rows - 10'd1;
  wire [9:0] seq_minus = seq_len - 10'd1;
  wire [15:0] seq_bytes = {6'd0, seq_len};
  wire [15:0] hidden_bytes = {5'd0, hidden};

  // common fields
  wire [`SMN_PITCH_W-1:0] pitch_lo = word[7][15:0];
  wire [`SMN_PITCH_W-1:0] pitch_hi = word[7][31:16];
  wire [15:0] head = word[6][15:0];
  wire addr_high = (word[3][31:21] != 11'd0) || (word[4][31:21] != 11'd0)
                 || (word[5][31:21] != 11'd0);
  wire pitch_odd = (pitch_lo[4:0] != 5'd0) || (pitch_hi[4:0] != 5'd0);
  wire step_head = flags != 8'd0 || word0_high || (word[1] != 32'd0) || (word[2] != 32'd0)
                 || (word[10] != 32'd0) || !tail_zero[12] || bad_rows || pitch_odd;

  // transfer fields
  wire [`SMN_ROW_BYTES_W-1:0] row_bytes = word[4][15:0];
  wire [`SMN_ROWS_W-1:0] xfer_rows = word[4][31:16];
  wire [15:0] xfer_minus = xfer_rows - 16'd1;

  wire bad_transfer = (flags != 8'd0) || word0_high || (word[2][31:8] != 24'd0)
                    || (word[3][31:21] != 11'd0) || (word[6][31:21] != 11'd0) || !tail_zero[7]
                    || (word[1][4:0] != 5'd0) || (word[3][4:0] != 5'd0) || (row_bytes[4:0] != 5'd0)
                    || (row_bytes == 16'd0) || (xfer_rows == 16'd0) || (word[5][4:0] != 5'd0)
                    || (word[6][4:0] != 5'd0);

  wire bad_param = (flags != 8'd0) || word0_high || (word[2][31:8] != 24'd0)
                 || (word[3][31:14] != 18'd0) || (word[5] != 32'd0) || (word[6] != 32'd0)
                 || !tail_zero[7] || (word[1][4:0] != 5'd0) || (word[3][4:0] != 5'd0)
                 || (row_bytes[4:0] != 5'd0) || (row_bytes == 16'd0) || (xfer_rows != 16'd1);

  // gemm fields
  wire [15:0] dim_k = word[6][15:0];
  wire [15:0] dim_n = word[6][31:16];
  wire [`SMN_SUB_BLOCKS_W-1:0] sub_blocks = word[10][7:0];

  wire dim_k_bad = (dim_k[4:0] != 5'd0) || (dim_k < 16'd32) || (dim_k > 16'd4096);
  wire dim_n_bad = (dim_n[4:0] != 5'd0) || (dim_n < 16'd32) || (dim_n > 16'd4096);

  wire bad_gemm = (flags[7:2] != 6'd0) || (gelu_flag && residual_flag) || word0_high
                || (word[1][4:0] != 5'd0) || (word[2][15:8] != 8'd0) || addr_high
                || (word[3][4:0] != 5'd0) || (word[4][4:0] != 5'd0) || (word[5][4:0] != 5'd0)
                || dim_k_bad || dim_n_bad || pitch_odd || (pitch_lo < dim_k) || (pitch_hi < dim_n)
                || (word[9][7:6] != 2'd0) || (word[9][15:14] != 2'd0) || (word[9][31:24] != 8'd0)
                || (word[10][31:8] != 24'd0) || (sub_blocks == 8'd0) || !tail_zero[12] || bad_rows;

  wire nofit_gemm = (dim_k[MULT_SHIFT-1:0] != {MULT_SHIFT{1'b0}})
                  || (dim_n[PE_SHIFT-1:0] != {PE_SHIFT{1'b0}});

  // attention fields, the head size is compared with the job's in the range phases
  wire bad_qk = step_head || addr_high || (word[3][1:0] != 2'd0) || (word[4][4:0] != 5'd0)
              || (word[5][1:0] != 2'd0) || (word[6][31:16] != 16'd0) || (pitch_lo < head)
              || (pitch_hi < seq_bytes) || (word[9][31:6] != 26'd0);

  wire bad_av = step_head || addr_high || (word[3][4:0] != 5'd0) || (word[4][1:0] != 2'd0)
              || (word[5][1:0] != 2'd0) || (word[6][31:16] != 16'd0) || (pitch_lo < seq_bytes)
              || (pitch_hi < head) || (word[9][31:6] != 26'd0);

  // row steps
  wire bad_softmax = step_head || (word[3][31:21] != 11'd0) || (word[4][31:21] != 11'd0)
                   || (word[3][4:0] != 5'd0) || (word[4][4:0] != 5'd0) || (word[5] != 32'd0)
                   || (word[6] != 32'd0) || (pitch_lo < seq_bytes) || (pitch_hi < seq_bytes)
                   || (word[8] != 32'd0) || (word[9] != 32'd0);

  wire bad_layernorm = step_head || (word[3][31:21] != 11'd0) || (word[4][31:21] != 11'd0)
                     || (word[3][4:0] != 5'd0) || (word[4][4:0] != 5'd0)
                     || (word[5][31:14] != 18'd0) || (word[5][4:0] != 5'd0)
                     || (word[6][31:14] != 18'd0) || (word[6][4:0] != 5'd0)
                     || (pitch_lo < hidden_bytes) || (pitch_hi < hidden_bytes)
                     || (word[8] != 32'd0) || (word[9][31:6] != 26'd0);

  wire bad_barrier = (flags != 8'd0) || word0_high || !tail_zero[1];

  // derived sizes
  wire [`SMN_CHUNK_W-1:0] gemm_blocks = dim_n[PE_SHIFT+9:PE_SHIFT];
  wire [11:0] payload_lines = ({4'd0, dim_k[12:5]} << TILE_LINE_SHIFT) + BIAS_LINES[11:0];
  wire [11:0] stride_lines = payload_lines + 12'd1;
  wire [`SMN_SUB_BLOCKS_W-1:0] sub_eff =
      ({2'd0, sub_blocks} < gemm_blocks) ? sub_blocks : gemm_blocks[7:0];
  // chunk and tile counts round up, so the low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] head_round = head + HALF_ROUND;
  wire [15:0] seq_round = seq_bytes + HALF_ROUND;
  wire [15:0] seq_tiles = seq_bytes + PE_ROUND;
  wire [15:0] head_tiles = head + PE_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  // tensors: a and b are read, c is written (the gemm residual is b)
  reg [`SMN_KIND_W-1:0] kind_next;
  reg bad_next;
  reg nofit_next;
  reg [`SMN_ROWS_W-1:0] rows_next;
  reg [`SMN_CHUNK_W-1:0] k_chunks_next;
  reg [`SMN_CHUNK_W-1:0] blocks_next;
  reg [`SMN_TOTAL_W-1:0] k_total_next;
  reg [`SMN_TOTAL_W-1:0] n_total_next;
  reg [`SMN_ROW_BYTES_W-1:0] a_bytes_next;
  reg [`SMN_ROW_BYTES_W-1:0] b_bytes_next;
  reg [`SMN_ROW_BYTES_W-1:0] c_bytes_next;
  // Each operand slot is as wide as the largest value it takes. Operand a
  // holds slots 5 to 0 in 10, 10, 16, 10, 10 and 16 bits, and b holds slots
  // 4 to 0 in 12, 16, 11, 11 and 16 bits.
  reg [71:0] op_a_next;
  reg [65:0] op_b_next;

  always @(*) begin
    kind_next     = KIND_BOUNDARY;
    bad_next      = 1'b1;
    nofit_next    = 1'b0;
    rows_next     = {6'd0, step_rows};
    k_chunks_next = dim_k[MULT_SHIFT+9:MULT_SHIFT];
    blocks_next   = gemm_blocks;
    k_total_next  = head[10:0];
    n_total_next  = {1'b0, seq_len};
    a_bytes_next  = 16'd0;
    b_bytes_next  = 16'd0;
    c_bytes_next  = 16'd0;
    op_a_next     = 72'd0;
    op_b_next     = 66'd0;
    if (is_load || is_store) begin
      kind_next    = is_load ? KIND_LOAD : KIND_STORE;
      bad_next     = bad_transfer;
      rows_next    = xfer_rows;
      a_bytes_next = row_bytes;
      op_a_next    = {10'd0, xfer_minus[9:0], xfer_minus, 10'd0, 10'd0, xfer_minus};
      op_b_next    = {{1'd0, word[5][31:21]}, word[5][20:5], 11'd0, 11'd0, word[6][20:5]};
    end else if (is_param) begin
      kind_next = KIND_PARAM;
      bad_next  = bad_param;
      rows_next = xfer_rows;
    end else if (is_gemm) begin
      kind_next = KIND_GEMM;
      bad_next = bad_gemm;
      nofit_next = nofit_gemm;
      a_bytes_next = dim_k;
      b_bytes_next = dim_n;
      c_bytes_next = dim_n;
      op_a_next = {
        gemm_blocks, {2'd0, sub_blocks}, {8'd0, sub_eff}, step_minus, step_minus, {6'd0, step_minus}
      };
      op_b_next = {
        stride_lines, {4'd0, payload_lines}, pitch_hi[15:5], pitch_hi[15:5], {5'd0, pitch_lo[15:5]}
      };
    end else if (is_qk || is_av) begin
      kind_next = is_qk ? KIND_QK : KIND_AV;
      bad_next = is_qk ? bad_qk : bad_av;
      k_chunks_next = is_qk ? head_round[HALF_SHIFT+9:HALF_SHIFT] : seq_round[HALF_SHIFT+9:HALF_SHIFT];
      blocks_next = is_qk ? seq_tiles[PE_SHIFT+9:PE_SHIFT] : head_tiles[PE_SHIFT+9:PE_SHIFT];
      k_total_next = is_qk ? head[10:0] : {1'b0, seq_len};
      n_total_next = is_qk ? {1'b0, seq_len} : head[10:0];
      a_bytes_next = is_qk ? head : seq_bytes;
      b_bytes_next = head;
      c_bytes_next = is_qk ? seq_bytes : head;
      op_a_next = {10'd0, 10'd0, head, step_minus, seq_minus, {6'd0, step_minus}};
      op_b_next = {
        12'd0,
        {11'd0, heads},
        pitch_hi[15:5],
        is_qk ? pitch_lo[15:5] : pitch_hi[15:5],
        {5'd0, pitch_lo[15:5]}
      };
    end else if (is_softmax || is_layernorm) begin
      kind_next    = is_softmax ? KIND_SOFTMAX : KIND_LAYERNORM;
      bad_next     = is_softmax ? bad_softmax : bad_layernorm;
      a_bytes_next = is_softmax ? seq_bytes : hidden_bytes;
      c_bytes_next = a_bytes_next;
      op_a_next    = {10'd0, 10'd0, 16'd0, step_minus, 10'd0, {6'd0, step_minus}};
      op_b_next    = {12'd0, 16'd0, pitch_hi[15:5], 11'd0, {5'd0, pitch_lo[15:5]}};
    end else if (is_boundary || is_end) begin
      kind_next = is_end ? KIND_END : KIND_BOUNDARY;
      bad_next  = bad_barrier;
    end
  end

  // field cycle
  wire fields;
  reg [`SMN_KIND_W-1:0] kind_reg;
  reg bad_reg;
  reg nofit_reg;
  reg gelu_reg;
  reg residual_reg;
  reg [`SMN_ROWS_W-1:0] rows_reg;
  reg [`SMN_CHUNK_W-1:0] k_chunks_reg;
  reg [`SMN_CHUNK_W-1:0] blocks_reg;
  reg [`SMN_TOTAL_W-1:0] k_total_reg;
  reg [`SMN_TOTAL_W-1:0] n_total_reg;
  reg [`SMN_K_LINES_W-1:0] k_lines_reg;
  reg [10:0] row_lines_reg;
  reg [34:0] mem_first_reg;
  reg [`SMN_ROW_BYTES_W-1:0] a_bytes_reg;
  reg [`SMN_ROW_BYTES_W-1:0] b_bytes_reg;
  reg [`SMN_ROW_BYTES_W-1:0] c_bytes_reg;
  reg [71:0] op_a_reg;
  reg [65:0] op_b_reg;

  always @(posedge clk) begin
    if (fields) begin
      kind_reg      <= kind_next;
      bad_reg       <= bad_next;
      nofit_reg     <= nofit_next;
      gelu_reg      <= gelu_flag;
      residual_reg  <= residual_flag;
      rows_reg      <= rows_next;
      k_chunks_reg  <= k_chunks_next;
      blocks_reg    <= blocks_next;
      k_total_reg   <= k_total_next;
      n_total_reg   <= n_total_next;
      k_lines_reg   <= dim_k[12:5];
      row_lines_reg <= row_bytes[15:5];
      mem_first_reg <= {word[2][7:0], word[1][31:5]};
      a_bytes_reg   <= a_bytes_next;
      b_bytes_reg   <= b_bytes_next;
      c_bytes_reg   <= c_bytes_next;
      op_a_reg      <= op_a_next;
      op_b_reg      <= op_b_next;
    end
  end

  // The range check takes six slots of 16 bits. A transfer's row count is the
  // only value of slot 4 of a above 10 bits, and it fills slot 0 too. Slot 5
  // of b takes the stride of slot 4, because a is zero in slot 5 for every
  // step but a GEMM, whose two strides are the same.
  wire [95:0] op_a = {
    {6'd0, op_a_reg[71:62]},
    {op_a_reg[15:10], op_a_reg[61:52]},
    op_a_reg[51:36],
    {6'd0, op_a_reg[35:26]},
    {6'd0, op_a_reg[25:16]},
    op_a_reg[15:0]
  };
  wire [95:0] op_b = {
    {4'd0, op_b_reg[65:54]},
    {4'd0, op_b_reg[65:54]},
    op_b_reg[53:38],
    {5'd0, op_b_reg[37:27]},
    {5'd0, op_b_reg[26:16]},
    op_b_reg[15:0]
  };

  // range check
  smn_cmdproc_range #(
      .SPAD_DEPTH(SPAD_DEPTH)
  ) u_range (
      .clk        (clk),
      .run        (run),
      .fields     (fields),
      .done       (done),
      .kind       (kind_reg),
      .field_bad  (bad_reg),
      .field_nofit(nofit_reg),
      .gelu       (gelu_reg),
      .residual   (residual_reg),
      .hidden     (hidden),
      .op_a       (op_a),
      .op_b       (op_b),
      .a_bytes    (a_bytes_reg),
      .b_bytes    (b_bytes_reg),
      .c_bytes    (c_bytes_reg),
      .row_lines  (row_lines_reg),
      .mem_first  (mem_first_reg),
      .a_addr     (word[3][20:0]),
      .b_addr     (word[5][20:0]),
      .c_addr     (word[4][20:0]),
      .param_addr (word[3][13:5]),
      .gamma      (word[5][13:0]),
      .beta       (word[6][13:0]),
      .same_pitch (pitch_lo == pitch_hi),
      .bad        (bad),
      .nofit      (nofit),
      .sub_lines  (sub_lines),
      .rd0_lo     (rd0_lo),
      .rd0_hi     (rd0_hi),
      .rd1_lo     (rd1_lo),
      .rd1_hi     (rd1_hi),
      .wr_lo      (wr_lo),
      .wr_hi      (wr_hi),
      .mem_hi     (mem_hi)
  );

  assign unbuilt = ((kind_reg == KIND_SOFTMAX) && (HAS_SOFTMAX == 0))
                 || ((kind_reg == KIND_LAYERNORM) && (HAS_LAYERNORM == 0));

  assign kind = kind_reg;
  assign rows = rows_reg;
  assign k_chunks = k_chunks_reg;
  assign blocks = blocks_reg;
  assign k_total = k_total_reg;
  assign n_total = n_total_reg;
  assign k_lines = k_lines_reg;
  assign mem_lo = mem_first_reg;

endmodule
