`include "smn_defs.vh"

module smn_cmdproc_decode #(
    parameter NUM_PE     = 32,
    parameter PE_MULTS   = 32,
    parameter SPAD_DEPTH = 2048
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire [     `SMN_SEQ_W-1:0] seq_len,
    input  wire                       instr_valid,
    output wire                       instr_ready,
    input  wire [   `SMN_INSTR_W-1:0] instr_data,
    input  wire [`SMN_PROG_LEN_W-1:0] instr_index,
    input  wire [    `SMN_AXI_AW-1:0] instr_addr,
    input  wire                       instr_end,
    output wire                       end_seen,
    output wire                       err_valid,
    output wire [    `SMN_CODE_W-1:0] err_code,
    output wire [    `SMN_AXI_AW-1:0] err_addr,
    output wire                       step_valid,
    input  wire                       step_ready,
    output wire [                2:0] step_kind,
    output wire [`SMN_PROG_LEN_W-1:0] step_index,
    output wire                       step_rd0_en,
    output wire [               15:0] step_rd0_lo,
    output wire [               15:0] step_rd0_hi,
    output wire                       step_rd1_en,
    output wire [               15:0] step_rd1_lo,
    output wire [               15:0] step_rd1_hi,
    output wire                       step_wr_en,
    output wire [               15:0] step_wr_lo,
    output wire [               15:0] step_wr_hi,
    output wire                       step_mem_en,
    output wire                       step_mem_write,
    output wire [               35:0] step_mem_lo,
    output wire [               35:0] step_mem_hi,
    output wire [    `SMN_AXI_AW-1:0] step_mem_addr,
    output wire [   `SMN_SPAD_AW-1:0] step_spad_addr,
    output wire [               15:0] step_row_bytes,
    output wire [               15:0] step_rows,
    output wire [               31:0] step_mem_stride,
    output wire [   `SMN_SPAD_AW-1:0] step_spad_stride,
    output wire [   `SMN_SPAD_AW-1:0] step_x_addr,
    output wire [   `SMN_SPAD_AW-1:0] step_y_addr,
    output wire [   `SMN_SPAD_AW-1:0] step_r_addr,
    output wire [               15:0] step_x_pitch,
    output wire [               15:0] step_y_pitch,
    output wire [                9:0] step_k_chunks,
    output wire [                9:0] step_blocks,
    output wire [                7:0] step_sub_blocks,
    output wire [     `SMN_DIM_W+4:0] step_payload,
    output wire [     `SMN_DIM_W+4:0] step_bias_offset,
    output wire [               31:0] step_factor,
    output wire [                5:0] step_shift,
    output wire [                5:0] step_res_shift,
    output wire [                7:0] step_res_scale,
    output wire                       step_gelu,
    output wire                       step_residual,
    output wire                       wt_push,
    input  wire                       wt_room,
    output wire [    `SMN_AXI_AW-1:0] wt_push_addr,
    output wire [               15:0] wt_push_tag,
    output wire [                9:0] wt_push_blocks,
    output wire [                7:0] wt_push_sub_blocks,
    output wire [     `SMN_DIM_W+4:0] wt_push_payload,
    output wire [               24:0] wt_push_sub_step
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam PAY_W = `SMN_DIM_W + 5;

  localparam KIND_LOAD = 3'd0;
  localparam KIND_STORE = 3'd1;
  localparam KIND_PARAM = 3'd2;
  localparam KIND_GEMM = 3'd3;
  localparam KIND_BOUNDARY = 3'd4;
  localparam KIND_END = 3'd5;

  localparam ST_IDLE = 2'd0;
  localparam ST_CHECK = 2'd1;
  localparam ST_HALT = 2'd2;

  // phases of ST_CHECK
  localparam PH_FIELDS = 4'd0;
  localparam PH_SUM_A = 4'd9;
  localparam PH_SUM_B = 4'd10;
  localparam PH_COMPARE = 4'd11;
  localparam PH_EMIT = 4'd12;

  // address limits in 32-byte lines
  localparam [15:0] ACT_LO_LINE = 16'h2000;
  localparam [15:0] ACT_HI_LINE = 16'h8000;
  localparam [15:0] PARAM_LINE = 16'h8000;
  localparam [15:0] GELU_LINES = 16'd8;
  localparam [9:0] PARAM_LINES = 10'd512;
  localparam [35:0] MEM_LINES = 36'h8_0000_0000;
  localparam integer HALF_LINES_INT = 2 * SPAD_DEPTH;
  localparam [35:0] HALF_LINES = {4'd0, HALF_LINES_INT[31:0]};
  localparam [15:0] DEPTH_ROWS = SPAD_DEPTH[15:0];
  localparam integer BIAS_BYTES_INT = 4 * NUM_PE;
  localparam [PAY_W-1:0] BIAS_BYTES = BIAS_BYTES_INT[PAY_W-1:0];
  localparam SMALL_BUILD = SPAD_DEPTH < `SMN_SPAD_MAX_DEPTH;

  localparam PE_SHIFT = $clog2(NUM_PE);
  localparam MULT_SHIFT = $clog2(PE_MULTS);
  localparam TILE_LINE_SHIFT = PE_SHIFT - 1;
  localparam BIAS_LINES = NUM_PE / 8;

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
  wire is_boundary = opcode == `SMN_OP_BOUNDARY;
  wire is_end = opcode == `SMN_OP_END;
  wire is_unbuilt = (opcode == `SMN_OP_QK) || (opcode == `SMN_OP_AV)
                  || (opcode == `SMN_OP_SOFTMAX) || (opcode == `SMN_OP_LAYERNORM);

  // transfer fields
  wire [15:0] row_bytes = word[4][15:0];
  wire [15:0] rows = word[4][31:16];
  wire [15:0] rows_minus = rows - 16'd1;

  wire bad_transfer = (flags != 8'd0) || word0_high || (word[2][31:8] != 24'd0)
                    || (word[3][31:21] != 11'd0) || (word[6][31:21] != 11'd0) || !tail_zero[7]
                    || (word[1][4:0] != 5'd0) || (word[3][4:0] != 5'd0) || (row_bytes[4:0] != 5'd0)
                    || (row_bytes == 16'd0) || (rows == 16'd0) || (word[5][4:0] != 5'd0)
                    || (word[6][4:0] != 5'd0);

  wire bad_param = (flags != 8'd0) || word0_high || (word[2][31:8] != 24'd0)
                 || (word[3][31:14] != 18'd0) || (word[5] != 32'd0) || (word[6] != 32'd0)
                 || !tail_zero[7] || (word[1][4:0] != 5'd0) || (word[3][4:0] != 5'd0)
                 || (row_bytes[4:0] != 5'd0) || (row_bytes == 16'd0) || (rows != 16'd1);

  // gemm fields
  wire [15:0] dim_k = word[6][15:0];
  wire [15:0] dim_n = word[6][31:16];
  wire [15:0] x_pitch = word[7][15:0];
  wire [15:0] y_pitch = word[7][31:16];
  wire [7:0] sub_blocks = word[10][7:0];

  wire dim_k_bad = (dim_k[4:0] != 5'd0) || (dim_k < 16'd32) || (dim_k > 16'd4096);
  wire dim_n_bad = (dim_n[4:0] != 5'd0) || (dim_n < 16'd32) || (dim_n > 16'd4096);

  wire bad_gemm = (flags[7:2] != 6'd0) || (gelu_flag && residual_flag) || word0_high
                || (word[1][4:0] != 5'd0) || (word[2][15:8] != 8'd0)
                || (word[3][31:21] != 11'd0) || (word[3][4:0] != 5'd0)
                || (word[4][31:21] != 11'd0) || (word[4][4:0] != 5'd0)
                || (word[5][31:21] != 11'd0) || (word[5][4:0] != 5'd0)
                || dim_k_bad || dim_n_bad || (x_pitch[4:0] != 5'd0) || (y_pitch[4:0] != 5'd0)
                || (x_pitch < dim_k) || (y_pitch < dim_n)
                || (word[9][7:6] != 2'd0) || (word[9][15:14] != 2'd0) || (word[9][31:24] != 8'd0)
                || (word[10][31:8] != 24'd0) || (sub_blocks == 8'd0) || !tail_zero[11];

  wire nofit_gemm = (dim_k[MULT_SHIFT-1:0] != {MULT_SHIFT{1'b0}})
                  || (dim_n[PE_SHIFT-1:0] != {PE_SHIFT{1'b0}});

  wire bad_barrier = (flags != 8'd0) || word0_high || !tail_zero[1];

  reg [1:0] state_reg;
  reg [3:0] phase_reg;
  reg [2:0] kind_reg;
  reg bad_reg;
  reg nofit_reg;
  reg unbuilt_reg;

  // derived sizes
  reg [7:0] k_lines_reg;
  reg [7:0] n_lines_reg;
  reg [9:0] blocks_reg;
  reg [9:0] k_chunks_reg;
  reg [11:0] payload_lines_reg;
  reg [7:0] sub_eff_reg;
  reg [15:0] row_lines_reg;

  wire [9:0] blocks_calc = dim_n[PE_SHIFT+9:PE_SHIFT];
  wire [11:0] payload_lines_calc = ({4'd0, dim_k[12:5]} << TILE_LINE_SHIFT) + BIAS_LINES[11:0];

  // products, one 16x16 multiplier shared by the phases and split into two
  // 16x8 halves to keep it inside a cycle
  reg [15:0] mul_a_reg;
  reg [15:0] mul_b_reg;
  reg [23:0] mul_low_reg;
  reg [23:0] mul_high_reg;
  reg [31:0] mul_p_reg;
  reg [31:0] prod_reg[0:4];
  reg [15:0] mul_a;
  reg [15:0] mul_b;
  wire [9:0] seq_minus = seq_len - 10'd1;
  wire [12:0] stride_lines = {1'b0, payload_lines_reg} + 13'd1;
  wire [2:0] prod_index = phase_reg[2:0] - 3'd4;

  always @(*) begin
    mul_a = 16'd0;
    mul_b = 16'd0;
    if (kind_reg == KIND_GEMM) begin
      case (phase_reg)
        4'd1: begin
          mul_a = {6'd0, seq_minus};
          mul_b = {5'd0, x_pitch[15:5]};
        end
        4'd2: begin
          mul_a = {6'd0, seq_minus};
          mul_b = {5'd0, y_pitch[15:5]};
        end
        4'd3: begin
          mul_a = {8'd0, sub_eff_reg};
          mul_b = {4'd0, payload_lines_reg};
        end
        4'd4: begin
          mul_a = {8'd0, sub_blocks};
          mul_b = {3'd0, stride_lines};
        end
        4'd5: begin
          mul_a = {6'd0, blocks_reg};
          mul_b = {3'd0, stride_lines};
        end
        default: begin
        end
      endcase
    end else begin
      case (phase_reg)
        4'd1: begin
          mul_a = rows_minus;
          mul_b = word[6][20:5];
        end
        4'd2: begin
          mul_a = rows_minus;
          mul_b = word[5][20:5];
        end
        4'd3: begin
          mul_a = rows_minus;
          mul_b = {5'd0, word[5][31:21]};
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    mul_a_reg <= mul_a;
    mul_b_reg <= mul_b;
    mul_low_reg <= mul_a_reg * mul_b_reg[7:0];
    mul_high_reg <= mul_a_reg * mul_b_reg[15:8];
    mul_p_reg <= {8'd0, mul_low_reg} + {mul_high_reg, 8'd0};
    if (phase_reg >= 4'd4 && phase_reg <= 4'd8) begin
      prod_reg[prod_index] <= mul_p_reg;
    end
  end

  // range ends, in lines
  wire [15:0] spad_lo = {word[3][20:5]};
  wire [15:0] x_lo = {word[3][20:5]};
  wire [15:0] y_lo = {word[4][20:5]};
  wire [15:0] r_lo = {word[5][20:5]};
  wire [34:0] mem_lo = {word[2][7:0], word[1][31:5]};
  wire [34:0] wt_lo = {word[2][7:0], word[1][31:5]};

  reg  [33:0] spad_end_reg;
  reg  [43:0] span_reg;
  reg  [45:0] mem_end_reg;
  reg  [33:0] x_end_reg;
  reg  [33:0] y_end_reg;
  reg  [33:0] r_end_reg;
  reg  [35:0] wt_end_reg;
  reg  [11:0] param_end_reg;

  always @(posedge clk) begin
    if (phase_reg == PH_SUM_A) begin
      spad_end_reg  <= {18'd0, spad_lo} + {2'd0, prod_reg[0]} + {18'd0, row_lines_reg};
      span_reg      <= {12'd0, prod_reg[1]} + ({12'd0, prod_reg[2]} << 16);
      x_end_reg     <= {18'd0, x_lo} + {2'd0, prod_reg[0]} + {26'd0, k_lines_reg};
      y_end_reg     <= {18'd0, y_lo} + {2'd0, prod_reg[1]} + {26'd0, n_lines_reg};
      r_end_reg     <= {18'd0, r_lo} + {2'd0, prod_reg[1]} + {26'd0, n_lines_reg};
      param_end_reg <= {3'd0, word[3][13:5]} + row_lines_reg[11:0];
    end
    if (phase_reg == PH_SUM_B) begin
      mem_end_reg <= {11'd0, mem_lo} + {2'd0, span_reg} + {30'd0, row_lines_reg};
      wt_end_reg  <= {1'd0, wt_lo} + {4'd0, prod_reg[4]};
    end
  end

  // a range of a small build must stay inside the rows of one group
  function automatic fits_build;
    input [13:0] first;
    input [13:0] last;
    begin
      if (SMALL_BUILD) begin
        fits_build = ({5'd0, first[10:0]} < DEPTH_ROWS) && ({5'd0, last[10:0]} < DEPTH_ROWS)
                   && (first[13:11] == last[13:11]);
      end else begin
        fits_build = 1'b1;
      end
    end
  endfunction

  function automatic in_act;
    input [15:0] lo;
    input [33:0] hi;
    begin
      in_act = (lo >= ACT_LO_LINE) && (hi <= {18'd0, ACT_HI_LINE});
    end
  endfunction

  // only the row and group bits of the last line are compared
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] spad_last = spad_end_reg[15:0] - 16'd1;
  wire [15:0] x_last = x_end_reg[15:0] - 16'd1;
  wire [15:0] y_last = y_end_reg[15:0] - 16'd1;
  wire [15:0] r_last = r_end_reg[15:0] - 16'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire x_ok = in_act(x_lo, x_end_reg);
  wire y_ok = in_act(y_lo, y_end_reg);
  wire r_ok = in_act(r_lo, r_end_reg);
  wire xy_overlap = (y_lo < x_end_reg[15:0]) && (x_lo < y_end_reg[15:0]);
  wire ry_overlap = (y_lo < r_end_reg[15:0]) && (r_lo < y_end_reg[15:0]);

  reg bad_range;
  reg nofit_range;
  always @(*) begin
    bad_range   = 1'b0;
    nofit_range = 1'b0;
    case (kind_reg)
      KIND_LOAD, KIND_STORE: begin
        bad_range   = !in_act(spad_lo, spad_end_reg) || (mem_end_reg > {10'd0, MEM_LINES});
        nofit_range = !fits_build(spad_lo[14:1], spad_last[14:1]);
      end
      KIND_PARAM: begin
        bad_range = ({2'd0, param_end_reg} > {4'd0, PARAM_LINES}) || (mem_end_reg > {10'd0, MEM_LINES});
      end
      KIND_GEMM: begin
        bad_range = !x_ok || !y_ok || xy_overlap || (residual_flag && (!r_ok || ry_overlap))
                  || (wt_end_reg > MEM_LINES);
        nofit_range = ({4'd0, prod_reg[2]} > HALF_LINES) || !fits_build(x_lo[14:1], x_last[14:1]) ||
            !fits_build(y_lo[14:1], y_last[14:1]) ||
            (residual_flag && !fits_build(r_lo[14:1], r_last[14:1]));
      end
      default: begin
      end
    endcase
  end

  // control
  reg err_valid_reg;
  reg [`SMN_CODE_W-1:0] err_code_reg;
  reg [AW-1:0] err_addr_reg;
  reg instr_ready_reg;
  reg end_seen_reg;
  reg verdict_bad_reg;
  reg verdict_nofit_reg;

  // step slot
  reg slot_valid_reg;
  reg [2:0] slot_kind_reg;
  reg [15:0] slot_index_reg;
  reg slot_rd0_en_reg;
  reg [15:0] slot_rd0_lo_reg;
  reg [15:0] slot_rd0_hi_reg;
  reg slot_rd1_en_reg;
  reg [15:0] slot_rd1_lo_reg;
  reg [15:0] slot_rd1_hi_reg;
  reg slot_wr_en_reg;
  reg [15:0] slot_wr_lo_reg;
  reg [15:0] slot_wr_hi_reg;
  reg slot_mem_en_reg;
  reg slot_mem_write_reg;
  reg [35:0] slot_mem_lo_reg;
  reg [35:0] slot_mem_hi_reg;
  reg [AW-1:0] slot_mem_addr_reg;
  reg [SAW-1:0] slot_spad_addr_reg;
  reg [15:0] slot_row_bytes_reg;
  reg [15:0] slot_rows_reg;
  reg [31:0] slot_mem_stride_reg;
  reg [SAW-1:0] slot_spad_stride_reg;
  reg [SAW-1:0] slot_x_addr_reg;
  reg [SAW-1:0] slot_y_addr_reg;
  reg [SAW-1:0] slot_r_addr_reg;
  reg [15:0] slot_x_pitch_reg;
  reg [15:0] slot_y_pitch_reg;
  reg [9:0] slot_k_chunks_reg;
  reg [9:0] slot_blocks_reg;
  reg [7:0] slot_sub_blocks_reg;
  reg [PAY_W-1:0] slot_payload_reg;
  reg [PAY_W-1:0] slot_bias_offset_reg;
  reg [31:0] slot_factor_reg;
  reg [5:0] slot_shift_reg;
  reg [5:0] slot_res_shift_reg;
  reg [7:0] slot_res_scale_reg;
  reg slot_gelu_reg;
  reg slot_residual_reg;

  // weight record
  reg wt_push_reg;
  reg [AW-1:0] wt_addr_reg;
  reg [15:0] wt_tag_reg;
  reg [9:0] wt_blocks_reg;
  reg [7:0] wt_sub_blocks_reg;
  reg [PAY_W-1:0] wt_payload_reg;
  reg [24:0] wt_sub_step_reg;

  wire                  emit_go = (state_reg == ST_CHECK) && (phase_reg == PH_EMIT)
                                && !verdict_bad_reg && !unbuilt_reg && !verdict_nofit_reg
                                && !slot_valid_reg && ((kind_reg != KIND_GEMM) || wt_room);
  wire [PAY_W-1:0] payload_bytes = {4'd0, payload_lines_reg, 5'd0};
  wire [PAY_W-1:0] bias_offset = payload_bytes - BIAS_BYTES;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg         <= ST_IDLE;
      phase_reg         <= PH_FIELDS;
      err_valid_reg     <= 1'b0;
      instr_ready_reg   <= 1'b0;
      end_seen_reg      <= 1'b0;
      wt_push_reg       <= 1'b0;
      verdict_bad_reg   <= 1'b0;
      verdict_nofit_reg <= 1'b0;
    end else begin
      err_valid_reg   <= 1'b0;
      instr_ready_reg <= 1'b0;
      end_seen_reg    <= 1'b0;
      wt_push_reg     <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          phase_reg <= PH_FIELDS;
          if (instr_valid && !instr_ready_reg) begin
            state_reg <= ST_CHECK;
          end else if (instr_end) begin
            // the program ran out without an END
            err_valid_reg <= 1'b1;
            err_code_reg  <= `SMN_EV_BAD_INSTR;
            err_addr_reg  <= instr_addr;
            state_reg     <= ST_HALT;
          end
        end
        ST_CHECK: begin
          if (phase_reg != PH_EMIT) begin
            phase_reg <= phase_reg + 4'd1;
          end
          if (phase_reg == PH_COMPARE) begin
            verdict_bad_reg   <= bad_reg || bad_range;
            verdict_nofit_reg <= nofit_reg || nofit_range;
          end
          if (phase_reg == PH_EMIT) begin
            if (verdict_bad_reg || unbuilt_reg || verdict_nofit_reg) begin
              err_valid_reg <= 1'b1;
              err_code_reg <= verdict_bad_reg ?
              `SMN_EV_BAD_INSTR
              : unbuilt_reg ? `SMN_EV_NOT_BUILT : `SMN_EV_NO_FIT;
              err_addr_reg <= instr_addr;
              state_reg <= ST_HALT;
            end else if (emit_go) begin
              instr_ready_reg <= 1'b1;
              wt_push_reg     <= kind_reg == KIND_GEMM;
              if (kind_reg == KIND_END) begin
                end_seen_reg <= 1'b1;
                state_reg    <= ST_HALT;
              end else begin
                state_reg <= ST_IDLE;
              end
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // field checks and sizes
  always @(posedge clk) begin
    if (state_reg == ST_CHECK && phase_reg == PH_FIELDS) begin
      unbuilt_reg <= 1'b0;
      nofit_reg   <= 1'b0;
      if (is_load || is_store) begin
        kind_reg <= is_load ? KIND_LOAD : KIND_STORE;
        bad_reg  <= bad_transfer;
      end else if (is_param) begin
        kind_reg <= KIND_PARAM;
        bad_reg  <= bad_param;
      end else if (is_gemm) begin
        kind_reg  <= KIND_GEMM;
        bad_reg   <= bad_gemm;
        nofit_reg <= nofit_gemm;
      end else if (is_boundary || is_end) begin
        kind_reg <= is_end ? KIND_END : KIND_BOUNDARY;
        bad_reg  <= bad_barrier;
      end else if (is_unbuilt) begin
        kind_reg    <= KIND_BOUNDARY;
        bad_reg     <= (flags != 8'd0) || word0_high;
        unbuilt_reg <= (flags == 8'd0) && !word0_high;
      end else begin
        kind_reg <= KIND_BOUNDARY;
        bad_reg  <= 1'b1;
      end
      k_lines_reg       <= dim_k[12:5];
      n_lines_reg       <= dim_n[12:5];
      blocks_reg        <= blocks_calc;
      k_chunks_reg      <= dim_k[MULT_SHIFT+9:MULT_SHIFT];
      payload_lines_reg <= payload_lines_calc;
      sub_eff_reg       <= ({2'd0, sub_blocks} < blocks_calc) ? sub_blocks : blocks_calc[7:0];
      row_lines_reg     <= {5'd0, row_bytes[15:5]};
    end
  end

  // step slot and weight record
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_valid_reg <= 1'b0;
    end else if (emit_go) begin
      slot_valid_reg <= 1'b1;
    end else if (step_ready) begin
      slot_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit_go) begin
      slot_kind_reg        <= kind_reg;
      slot_index_reg       <= instr_index;
      slot_mem_addr_reg    <= {word[2][7:0], word[1]};
      slot_row_bytes_reg   <= row_bytes;
      slot_rows_reg        <= rows;
      slot_mem_stride_reg  <= word[5];
      slot_spad_stride_reg <= word[6][SAW-1:0];
      slot_spad_addr_reg   <= word[3][SAW-1:0];
      slot_rd0_en_reg      <= 1'b0;
      slot_rd1_en_reg      <= 1'b0;
      slot_wr_en_reg       <= 1'b0;
      slot_mem_en_reg      <= 1'b0;
      slot_mem_write_reg   <= 1'b0;
      slot_rd0_lo_reg      <= spad_lo;
      slot_rd0_hi_reg      <= spad_end_reg[15:0];
      slot_rd1_lo_reg      <= r_lo;
      slot_rd1_hi_reg      <= r_end_reg[15:0];
      slot_wr_lo_reg       <= spad_lo;
      slot_wr_hi_reg       <= spad_end_reg[15:0];
      slot_mem_lo_reg      <= {1'b0, mem_lo};
      slot_mem_hi_reg      <= mem_end_reg[35:0];
      case (kind_reg)
        KIND_LOAD: begin
          slot_wr_en_reg  <= 1'b1;
          slot_mem_en_reg <= 1'b1;
        end
        KIND_STORE: begin
          slot_rd0_en_reg    <= 1'b1;
          slot_mem_en_reg    <= 1'b1;
          slot_mem_write_reg <= 1'b1;
        end
        KIND_PARAM: begin
          slot_spad_addr_reg   <= {1'b1, 6'd0, word[3][13:0]};
          slot_mem_stride_reg  <= 32'd0;
          slot_spad_stride_reg <= {SAW{1'b0}};
          slot_wr_en_reg       <= 1'b1;
          slot_wr_lo_reg       <= PARAM_LINE + {7'd0, word[3][13:5]};
          slot_wr_hi_reg       <= PARAM_LINE + {4'd0, param_end_reg};
          slot_mem_en_reg      <= 1'b1;
        end
        KIND_GEMM: begin
          slot_rd0_en_reg <= 1'b1;
          slot_rd0_lo_reg <= x_lo;
          slot_rd0_hi_reg <= x_end_reg[15:0];
          slot_wr_en_reg  <= 1'b1;
          slot_wr_lo_reg  <= y_lo;
          slot_wr_hi_reg  <= y_end_reg[15:0];
          slot_rd1_en_reg <= residual_flag || gelu_flag;
          if (gelu_flag) begin
            slot_rd1_lo_reg <= PARAM_LINE;
            slot_rd1_hi_reg <= PARAM_LINE + GELU_LINES;
          end
        end
        default: begin
        end
      endcase
      slot_x_addr_reg      <= word[3][SAW-1:0];
      slot_y_addr_reg      <= word[4][SAW-1:0];
      slot_r_addr_reg      <= word[5][SAW-1:0];
      slot_x_pitch_reg     <= x_pitch;
      slot_y_pitch_reg     <= y_pitch;
      slot_k_chunks_reg    <= k_chunks_reg;
      slot_blocks_reg      <= blocks_reg;
      slot_sub_blocks_reg  <= sub_blocks;
      slot_payload_reg     <= payload_bytes;
      slot_bias_offset_reg <= bias_offset;
      slot_factor_reg      <= word[8];
      slot_shift_reg       <= word[9][5:0];
      slot_res_shift_reg   <= word[9][13:8];
      slot_res_scale_reg   <= word[9][23:16];
      slot_gelu_reg        <= gelu_flag;
      slot_residual_reg    <= residual_flag;
      wt_addr_reg          <= {word[2][7:0], word[1]};
      wt_tag_reg           <= word[2][31:16];
      wt_blocks_reg        <= blocks_reg;
      wt_sub_blocks_reg    <= sub_blocks;
      wt_payload_reg       <= payload_bytes;
      wt_sub_step_reg      <= {prod_reg[3][19:0], 5'd0};
    end
  end

  assign instr_ready        = instr_ready_reg;
  assign end_seen           = end_seen_reg;
  assign err_valid          = err_valid_reg;
  assign err_code           = err_code_reg;
  assign err_addr           = err_addr_reg;

  assign step_valid         = slot_valid_reg;
  assign step_kind          = slot_kind_reg;
  assign step_index         = slot_index_reg;
  assign step_rd0_en        = slot_rd0_en_reg;
  assign step_rd0_lo        = slot_rd0_lo_reg;
  assign step_rd0_hi        = slot_rd0_hi_reg;
  assign step_rd1_en        = slot_rd1_en_reg;
  assign step_rd1_lo        = slot_rd1_lo_reg;
  assign step_rd1_hi        = slot_rd1_hi_reg;
  assign step_wr_en         = slot_wr_en_reg;
  assign step_wr_lo         = slot_wr_lo_reg;
  assign step_wr_hi         = slot_wr_hi_reg;
  assign step_mem_en        = slot_mem_en_reg;
  assign step_mem_write     = slot_mem_write_reg;
  assign step_mem_lo        = slot_mem_lo_reg;
  assign step_mem_hi        = slot_mem_hi_reg;
  assign step_mem_addr      = slot_mem_addr_reg;
  assign step_spad_addr     = slot_spad_addr_reg;
  assign step_row_bytes     = slot_row_bytes_reg;
  assign step_rows          = slot_rows_reg;
  assign step_mem_stride    = slot_mem_stride_reg;
  assign step_spad_stride   = slot_spad_stride_reg;
  assign step_x_addr        = slot_x_addr_reg;
  assign step_y_addr        = slot_y_addr_reg;
  assign step_r_addr        = slot_r_addr_reg;
  assign step_x_pitch       = slot_x_pitch_reg;
  assign step_y_pitch       = slot_y_pitch_reg;
  assign step_k_chunks      = slot_k_chunks_reg;
  assign step_blocks        = slot_blocks_reg;
  assign step_sub_blocks    = slot_sub_blocks_reg;
  assign step_payload       = slot_payload_reg;
  assign step_bias_offset   = slot_bias_offset_reg;
  assign step_factor        = slot_factor_reg;
  assign step_shift         = slot_shift_reg;
  assign step_res_shift     = slot_res_shift_reg;
  assign step_res_scale     = slot_res_scale_reg;
  assign step_gelu          = slot_gelu_reg;
  assign step_residual      = slot_residual_reg;

  assign wt_push            = wt_push_reg;
  assign wt_push_addr       = wt_addr_reg;
  assign wt_push_tag        = wt_tag_reg;
  assign wt_push_blocks     = wt_blocks_reg;
  assign wt_push_sub_blocks = wt_sub_blocks_reg;
  assign wt_push_payload    = wt_payload_reg;
  assign wt_push_sub_step   = wt_sub_step_reg;

endmodule
