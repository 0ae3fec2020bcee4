`include "smn_defs.vh"

module smn_tile_seq #(
    parameter NUM_PE   = 32,
    parameter PE_MULTS = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         step_valid,
    output wire                         step_ready,
    input  wire [      `SMN_MODE_W-1:0] step_mode,
    input  wire [       `SMN_SEQ_W-1:0] step_rows,
    input  wire [     `SMN_SPAD_AW-1:0] step_x_addr,
    input  wire [     `SMN_SPAD_AW-1:0] step_y_addr,
    input  wire [     `SMN_SPAD_AW-1:0] step_r_addr,
    input  wire [     `SMN_PITCH_W-1:0] step_x_pitch,
    input  wire [     `SMN_PITCH_W-1:0] step_y_pitch,
    input  wire [     `SMN_PITCH_W-1:0] step_w_pitch,
    input  wire [     `SMN_CHUNK_W-1:0] step_k_chunks,
    input  wire [     `SMN_CHUNK_W-1:0] step_blocks,
    input  wire [     `SMN_TOTAL_W-1:0] step_k_total,
    input  wire [     `SMN_TOTAL_W-1:0] step_n_total,
    input  wire [`SMN_SUB_BLOCKS_W-1:0] step_sub_blocks,
    input  wire [   `SMN_K_LINES_W-1:0] step_k_lines,
    input  wire [    `SMN_FACTOR_W-1:0] step_factor,
    input  wire [     `SMN_SHIFT_W-1:0] step_shift,
    input  wire [     `SMN_SHIFT_W-1:0] step_res_shift,
    input  wire [ `SMN_RES_SCALE_W-1:0] step_res_scale,
    input  wire                         step_gelu,
    input  wire                         step_residual,
    input  wire [                  1:0] half_ready,
    input  wire [`SMN_SUB_BLOCKS_W-1:0] half_ok0,
    input  wire [`SMN_SUB_BLOCKS_W-1:0] half_ok1,
    output wire                         half_consume,
    output wire                         half_consume_half,
    output wire                         tc_valid,
    input  wire                         tc_ready,
    output wire [      `SMN_MODE_W-1:0] tc_mode,
    output wire                         tc_bank,
    output wire                         tc_first,
    output wire                         tc_last,
    output wire [     `SMN_SPAD_AW-1:0] tc_w_addr,
    output wire [     `SMN_PITCH_W-1:0] tc_w_pitch,
    output wire                         tc_bias_en,
    output wire [     `SMN_SPAD_AW-1:0] tc_bias_addr,
    output wire [     `SMN_SPAD_AW-1:0] tc_x_addr,
    output wire [     `SMN_PITCH_W-1:0] tc_x_pitch,
    output wire [    `SMN_PSUM_ROW_W:0] tc_rows,
    output wire [    `SMN_PSUM_ROW_W:0] tc_rows_valid,
    output wire [`SMN_LANE_COUNT_W-1:0] tc_k_valid,
    output wire [`SMN_LANE_COUNT_W-1:0] tc_n_valid,
    output wire                         tc_release,
    output wire                         tc_half,
    output wire                         rc_valid,
    input  wire                         rc_ready,
    output wire                         rc_bank,
    output wire [      `SMN_MODE_W-1:0] rc_mode,
    output wire [     `SMN_SPAD_AW-1:0] rc_dst_addr,
    output wire [     `SMN_PITCH_W-1:0] rc_dst_pitch,
    output wire [    `SMN_PSUM_ROW_W:0] rc_rows_valid,
    output wire [`SMN_LANE_COUNT_W-1:0] rc_cols_valid,
    output wire [    `SMN_FACTOR_W-1:0] rc_factor,
    output wire [     `SMN_SHIFT_W-1:0] rc_shift,
    output wire                         rc_gelu,
    output wire                         rc_gelu_load,
    output wire                         rc_residual,
    output wire [     `SMN_SPAD_AW-1:0] rc_res_addr,
    output wire [ `SMN_RES_SCALE_W-1:0] rc_res_scale,
    output wire [     `SMN_SHIFT_W-1:0] rc_res_shift,
    input  wire                         rq_pass_done,
    output wire                         step_done,
    output wire                         gemm_active,
    output wire                         idle
);

  localparam SAW = `SMN_SPAD_AW;
  localparam K_W = `SMN_K_LINES_W;
  localparam ROW_W = `SMN_PSUM_ROW_W + 1;
  localparam LANE_W = `SMN_LANE_COUNT_W;
  localparam HALF = PE_MULTS / 2;
  localparam PE_SHIFT = $clog2(NUM_PE);
  localparam HALF_SHIFT = $clog2(PE_MULTS) - 1;
  localparam integer TILE_BYTES_INT = NUM_PE * PE_MULTS / 2;
  localparam [SAW-1:0] TILE_BYTES = TILE_BYTES_INT[SAW-1:0];
  localparam [SAW-1:0] HALF1_BASE = 21'h20000;
  localparam [`SMN_SEQ_W-1:0] CHUNK_ROWS = `SMN_PSUM_ROWS;
  localparam [ROW_W-1:0] MIN_ROWS = `SMN_MIN_PASS_ROWS;
  localparam [LANE_W-1:0] K_VALID = PE_MULTS[5:0];
  localparam [LANE_W-1:0] N_VALID = NUM_PE[5:0];
  localparam [LANE_W-1:0] HALF_LANES = HALF[5:0];
  localparam [`SMN_TOTAL_W-1:0] HALF_COUNT = HALF[10:0];
  localparam [`SMN_TOTAL_W-1:0] PE_COUNT = NUM_PE[10:0];
  localparam [SAW-1:0] K_STEP = PE_MULTS[SAW-1:0];
  localparam [SAW-1:0] HALF_STEP = HALF[SAW-1:0];
  localparam [SAW-1:0] N_STEP = NUM_PE[SAW-1:0];
  localparam integer BIAS_BYTES_INT = 4 * NUM_PE;
  localparam [SAW-1:0] BIAS_BYTES = BIAS_BYTES_INT[SAW-1:0];
  localparam ROW_SHIFT = `SMN_PSUM_ROW_W;

  // requantizer context: the output rows, then the requantization and residual
  localparam RC_ROWS_W = 1 + `SMN_MODE_W + SAW + `SMN_PITCH_W + ROW_W + LANE_W;
  localparam RC_QUANT_W = `SMN_FACTOR_W + 2 * `SMN_SHIFT_W + 1 + 1 + 1 + SAW + `SMN_RES_SCALE_W;
  localparam RC_W = RC_ROWS_W + RC_QUANT_W;
  localparam RC_DEPTH = 2;
  localparam PASS_DEPTH = 4;
  localparam PASS_W = 2;

  // step constants
  reg busy_reg;
  reg started_reg;
  reg [`SMN_MODE_W-1:0] mode_reg;
  reg [`SMN_SEQ_W-1:0] rows_reg;
  reg [SAW-1:0] x_base_reg;
  reg [`SMN_PITCH_W-1:0] x_pitch_reg;
  reg [`SMN_PITCH_W-1:0] y_pitch_reg;
  reg [`SMN_PITCH_W-1:0] w_pitch_reg;
  reg [`SMN_CHUNK_W-1:0] k_chunks_reg;
  reg [`SMN_TOTAL_W-1:0] k_total_reg;
  reg [`SMN_SUB_BLOCKS_W-1:0] sub_blocks_reg;
  reg [K_W-1:0] k_lines_reg;
  reg [`SMN_FACTOR_W-1:0] factor_reg;
  reg [`SMN_SHIFT_W-1:0] shift_reg;
  reg [`SMN_SHIFT_W-1:0] res_shift_reg;
  reg [`SMN_RES_SCALE_W-1:0] res_scale_reg;
  reg gelu_reg;
  reg residual_reg;

  // loop state of the next command
  reg [`SMN_CHUNK_W-1:0] k_left_reg;
  reg first_k_reg;
  reg [`SMN_TOTAL_W-1:0] k_rest_reg;
  reg [`SMN_TOTAL_W-1:0] n_rest_reg;
  reg [`SMN_SEQ_W-1:0] rows_left_reg;
  reg [`SMN_CHUNK_W-1:0] blocks_left_reg;
  reg [`SMN_SUB_BLOCKS_W-1:0] sub_left_reg;
  reg [`SMN_SUB_BLOCKS_W-1:0] block_in_sub_reg;
  reg half_reg;
  reg bank_reg;
  reg first_pass_reg;
  reg [SAW-1:0] block_base_reg;
  reg [SAW-1:0] w_addr_reg;
  reg [SAW-1:0] x_row_reg;
  reg [SAW-1:0] x_addr_reg;
  reg [SAW-1:0] y_col_reg;
  reg [SAW-1:0] y_row_reg;
  reg [SAW-1:0] r_col_reg;
  reg [SAW-1:0] r_row_reg;

  // command at the port
  reg tc_valid_reg;
  reg [`SMN_MODE_W-1:0] tc_mode_reg;
  reg tc_bank_reg;
  reg tc_first_reg;
  reg tc_last_reg;
  reg tc_bias_en_reg;
  reg [SAW-1:0] tc_w_addr_reg;
  reg [`SMN_PITCH_W-1:0] tc_w_pitch_reg;
  reg [SAW-1:0] tc_bias_addr_reg;
  reg [SAW-1:0] tc_x_addr_reg;
  reg [ROW_W-1:0] tc_rows_valid_reg;
  reg [LANE_W-1:0] tc_k_valid_reg;
  reg [LANE_W-1:0] tc_n_valid_reg;
  reg [`SMN_PITCH_W-1:0] tc_x_pitch_reg;
  reg tc_release_reg;
  reg tc_half_reg;

  // contexts and passes in flight
  reg [RC_W-1:0] rc_fifo_reg[0:RC_DEPTH-1];
  reg rc_head_reg;
  reg [1:0] rc_count_reg;
  reg [PASS_W-1:0] pass_fifo_reg[0:PASS_DEPTH-1];
  reg [1:0] pass_head_reg;
  reg [1:0] pass_tail_reg;
  reg [2:0] pass_count_reg;
  reg [2:0] gemm_passes_reg;

  wire gemm = mode_reg == `SMN_MODE_8X4;
  wire qk = mode_reg == `SMN_MODE_QK;
  wire accept_gemm = step_mode == `SMN_MODE_8X4;
  wire [`SMN_SUB_BLOCKS_W-1:0] half_ok = half_reg ? half_ok1 : half_ok0;
  wire weights_ok = !gemm || (half_ready[half_reg] && (half_ok > block_in_sub_reg));
  wire last_k = k_left_reg == 10'd1;
  wire last_chunk = rows_left_reg <= CHUNK_ROWS;
  wire last_in_sub = gemm && (sub_left_reg == 8'd1);
  wire last_block = blocks_left_reg == 10'd1;
  wire queues_ok = (rc_count_reg != RC_DEPTH[1:0]) && (pass_count_reg != PASS_DEPTH[2:0]);
  wire load = busy_reg && (!tc_valid_reg || tc_ready) && weights_ok && (!first_k_reg || queues_ok);
  wire accept = step_valid && !busy_reg;
  wire rc_pop = rc_valid && rc_ready;

  // per k chunk and per block: packed tiles, key tiles or output tiles, where
  // a GEMM block holds K x NUM_PE weights of four bits and then the biases
  wire [SAW-1:0] weight_bytes = {{(SAW - K_W) {1'b0}}, k_lines_reg} << (PE_SHIFT + 4);
  wire [SAW-1:0] payload_bytes = weight_bytes + BIAS_BYTES;
  wire [SAW-1:0] pitch_wide = {{(SAW - 16) {1'b0}}, w_pitch_reg};
  wire [SAW-1:0] w_step = gemm ? TILE_BYTES : qk ? HALF_STEP : pitch_wide << HALF_SHIFT;
  wire [SAW-1:0] x_step = gemm ? K_STEP : HALF_STEP;
  wire [SAW-1:0] block_step = gemm ? payload_bytes : qk ? pitch_wide << PE_SHIFT : N_STEP;

  wire [ROW_W-1:0] rows_valid_next = last_chunk ? rows_left_reg[ROW_W-1:0] : CHUNK_ROWS[ROW_W-1:0];
  wire [LANE_W-1:0] k_valid_next =
      !gemm ? ((k_rest_reg < HALF_COUNT) ? k_rest_reg[5:0] : HALF_LANES) : K_VALID;
  wire [LANE_W-1:0] n_valid_next =
      !gemm ? ((n_rest_reg < PE_COUNT) ? n_rest_reg[5:0] : N_VALID) : N_VALID;
  wire [SAW-1:0] x_chunk_step = {x_pitch_reg[SAW-ROW_SHIFT-1:0], {ROW_SHIFT{1'b0}}};
  wire [SAW-1:0] y_chunk_step = {y_pitch_reg[SAW-ROW_SHIFT-1:0], {ROW_SHIFT{1'b0}}};
  wire [SAW-1:0] x_row_next = x_row_reg + x_chunk_step;
  wire [SAW-1:0] y_row_next = y_row_reg + y_chunk_step;
  wire [SAW-1:0] r_row_next = r_row_reg + y_chunk_step;
  wire [SAW-1:0] y_col_next = y_col_reg + N_STEP;
  wire [SAW-1:0] r_col_next = r_col_reg + N_STEP;
  wire [SAW-1:0] block_next = block_base_reg + block_step;
  wire [`SMN_CHUNK_W-1:0] blocks_after = blocks_left_reg - 10'd1;
  wire [SAW-1:0] other_half_base = half_reg ? {SAW{1'b0}} : HALF1_BASE;
  wire [SAW-1:0] first_block = !accept_gemm ? step_r_addr : half_reg ? HALF1_BASE : {SAW{1'b0}};

  // step intake
  always @(posedge clk) begin
    if (accept) begin
      mode_reg       <= step_mode;
      rows_reg       <= step_rows;
      x_base_reg     <= step_x_addr;
      x_pitch_reg    <= step_x_pitch;
      y_pitch_reg    <= step_y_pitch;
      w_pitch_reg    <= step_w_pitch;
      k_chunks_reg   <= step_k_chunks;
      k_total_reg    <= step_k_total;
      sub_blocks_reg <= step_sub_blocks;
      k_lines_reg    <= step_k_lines;
      factor_reg     <= step_factor;
      shift_reg      <= step_shift;
      res_shift_reg  <= step_res_shift;
      res_scale_reg  <= step_res_scale;
      gelu_reg       <= step_gelu;
      residual_reg   <= step_residual;
    end
  end

  // tile loops: block, then token chunk, then k chunk
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg    <= 1'b0;
      started_reg <= 1'b0;
      half_reg    <= 1'b0;
      bank_reg    <= 1'b0;
    end else if (accept) begin
      busy_reg <= 1'b1;
      started_reg <= 1'b0;
      k_left_reg <= step_k_chunks;
      first_k_reg <= 1'b1;
      k_rest_reg <= step_k_total;
      n_rest_reg <= step_n_total;
      rows_left_reg <= step_rows;
      blocks_left_reg <= step_blocks;
      sub_left_reg <= ({2'd0, step_sub_blocks} < step_blocks) ? step_sub_blocks : step_blocks[7:0];
      block_in_sub_reg <= 8'd0;
      first_pass_reg <= 1'b1;
      block_base_reg <= first_block;
      w_addr_reg <= first_block;
      x_row_reg <= step_x_addr;
      x_addr_reg <= step_x_addr;
      y_col_reg <= step_y_addr;
      y_row_reg <= step_y_addr;
      r_col_reg <= step_r_addr;
      r_row_reg <= step_r_addr;
    end else if (load) begin
      started_reg <= 1'b1;
      if (first_k_reg) begin
        first_pass_reg <= 1'b0;
      end
      if (!last_k) begin
        k_left_reg  <= k_left_reg - 10'd1;
        first_k_reg <= 1'b0;
        k_rest_reg  <= k_rest_reg - HALF_COUNT;
        w_addr_reg  <= w_addr_reg + w_step;
        x_addr_reg  <= x_addr_reg + x_step;
      end else begin
        k_left_reg  <= k_chunks_reg;
        first_k_reg <= 1'b1;
        k_rest_reg  <= k_total_reg;
        bank_reg    <= !bank_reg;
        if (!last_chunk) begin
          rows_left_reg <= rows_left_reg - CHUNK_ROWS;
          x_row_reg     <= x_row_next;
          x_addr_reg    <= x_row_next;
          w_addr_reg    <= block_base_reg;
          y_row_reg     <= y_row_next;
          r_row_reg     <= r_row_next;
        end else begin
          rows_left_reg   <= rows_reg;
          x_row_reg       <= x_base_reg;
          x_addr_reg      <= x_base_reg;
          y_col_reg       <= y_col_next;
          y_row_reg       <= y_col_next;
          r_col_reg       <= r_col_next;
          r_row_reg       <= r_col_next;
          n_rest_reg      <= n_rest_reg - PE_COUNT;
          blocks_left_reg <= blocks_after;
          if (!last_in_sub) begin
            sub_left_reg     <= sub_left_reg - 8'd1;
            block_in_sub_reg <= block_in_sub_reg + 8'd1;
            block_base_reg   <= block_next;
            w_addr_reg       <= block_next;
          end else begin
            half_reg <= !half_reg;
            block_in_sub_reg <= 8'd0;
            block_base_reg <= other_half_base;
            w_addr_reg <= other_half_base;
            sub_left_reg     <= ({2'd0, sub_blocks_reg} < blocks_after) ? sub_blocks_reg
                                                                        : blocks_after[7:0];
          end
          if (last_block) begin
            busy_reg <= 1'b0;
          end
        end
      end
    end
  end

  // command register
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tc_valid_reg <= 1'b0;
    end else if (load) begin
      tc_valid_reg <= 1'b1;
    end else if (tc_ready) begin
      tc_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      tc_mode_reg       <= mode_reg;
      tc_bank_reg       <= bank_reg;
      tc_first_reg      <= first_k_reg;
      tc_last_reg       <= last_k;
      tc_bias_en_reg    <= first_k_reg && gemm;
      tc_w_addr_reg     <= w_addr_reg;
      tc_w_pitch_reg    <= w_pitch_reg;
      tc_bias_addr_reg  <= gemm ? block_base_reg + weight_bytes : {SAW{1'b0}};
      tc_x_addr_reg     <= x_addr_reg;
      tc_x_pitch_reg    <= x_pitch_reg;
      tc_rows_valid_reg <= rows_valid_next;
      tc_k_valid_reg    <= k_valid_next;
      tc_n_valid_reg    <= n_valid_next;
      tc_release_reg    <= last_k && last_chunk && last_in_sub;
      tc_half_reg       <= half_reg;
    end
  end

  // one requantizer context per pass, queued at its first command
  wire pass_push = load && first_k_reg;
  wire pass_pop = rq_pass_done && (pass_count_reg != 3'd0);
  // both queues take an entry at each pass, so their tails move together
  wire rc_tail = pass_tail_reg[0];
  wire [RC_W-1:0] rc_push_rec = {
    bank_reg,
    mode_reg,
    y_row_reg,
    y_pitch_reg,
    rows_valid_next,
    n_valid_next,
    factor_reg,
    shift_reg,
    gelu_reg,
    gelu_reg && first_pass_reg,
    residual_reg,
    r_row_reg,
    res_scale_reg,
    res_shift_reg
  };

  always @(posedge clk) begin
    if (pass_push) begin
      rc_fifo_reg[rc_tail]         <= rc_push_rec;
      pass_fifo_reg[pass_tail_reg] <= {gemm, last_chunk && last_block};
    end
  end

  wire [PASS_W-1:0] pass_head = pass_fifo_reg[pass_head_reg];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rc_head_reg     <= 1'b0;
      rc_count_reg    <= 2'd0;
      pass_head_reg   <= 2'd0;
      pass_tail_reg   <= 2'd0;
      pass_count_reg  <= 3'd0;
      gemm_passes_reg <= 3'd0;
    end else begin
      if (pass_push) begin
        pass_tail_reg <= pass_tail_reg + 2'd1;
      end
      if (rc_pop) begin
        rc_head_reg <= !rc_head_reg;
      end
      if (pass_pop) begin
        pass_head_reg <= pass_head_reg + 2'd1;
      end
      rc_count_reg <= rc_count_reg + (pass_push ? 2'd1 : 2'd0) - (rc_pop ? 2'd1 : 2'd0);
      pass_count_reg <= pass_count_reg + (pass_push ? 3'd1 : 3'd0) - (pass_pop ? 3'd1 : 3'd0);
      gemm_passes_reg <= gemm_passes_reg + ((pass_push && gemm) ? 3'd1 : 3'd0)
                       - ((pass_pop && pass_head[1]) ? 3'd1 : 3'd0);
    end
  end

  assign step_ready = !busy_reg;
  assign half_consume = load && last_k && last_chunk && last_in_sub;
  assign half_consume_half = half_reg;

  assign tc_valid = tc_valid_reg;
  assign tc_mode = tc_mode_reg;
  assign tc_bank = tc_bank_reg;
  assign tc_first = tc_first_reg;
  assign tc_last = tc_last_reg;
  assign tc_w_addr = tc_w_addr_reg;
  assign tc_w_pitch = tc_w_pitch_reg;
  assign tc_bias_en = tc_bias_en_reg;
  assign tc_bias_addr = tc_bias_addr_reg;
  assign tc_x_addr = tc_x_addr_reg;
  assign tc_x_pitch = tc_x_pitch_reg;
  assign tc_rows = (tc_rows_valid_reg < MIN_ROWS) ? MIN_ROWS : tc_rows_valid_reg;
  assign tc_rows_valid = tc_rows_valid_reg;
  assign tc_k_valid = tc_k_valid_reg;
  assign tc_n_valid = tc_n_valid_reg;
  assign tc_release = tc_release_reg;
  assign tc_half = tc_half_reg;

  assign rc_valid = rc_count_reg != 2'd0;
  assign {rc_bank, rc_mode, rc_dst_addr, rc_dst_pitch, rc_rows_valid, rc_cols_valid, rc_factor,
          rc_shift, rc_gelu, rc_gelu_load, rc_residual, rc_res_addr, rc_res_scale, rc_res_shift} =
      rc_fifo_reg[rc_head_reg];

  assign step_done = pass_pop && pass_head[0];
  assign gemm_active = (busy_reg && started_reg && gemm) || (tc_valid_reg && (tc_mode_reg == `SMN_MODE_8X4))
                     || (gemm_passes_reg != 3'd0);
  assign idle = !busy_reg && !tc_valid_reg && (pass_count_reg == 3'd0) && (rc_count_reg == 2'd0);

endmodule
