`include "smn_defs.vh"

module smn_cmdproc_decode #(
    parameter NUM_PE        = 32,
    parameter PE_MULTS      = 32,
    parameter SPAD_DEPTH    = 2048,
    parameter HAS_SOFTMAX   = 0,
    parameter HAS_LAYERNORM = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire [       `SMN_SEQ_W-1:0] seq_len,
    input  wire [    `SMN_HIDDEN_W-1:0] hidden,
    input  wire [     `SMN_HEADS_W-1:0] heads,
    input  wire                         instr_valid,
    output wire                         instr_ready,
    input  wire [     `SMN_INSTR_W-1:0] instr_data,
    input  wire [  `SMN_PROG_LEN_W-1:0] instr_index,
    input  wire [      `SMN_AXI_AW-1:0] instr_addr,
    input  wire                         instr_end,
    output wire                         end_seen,
    output wire                         err_valid,
    output wire [      `SMN_CODE_W-1:0] err_code,
    output wire [      `SMN_AXI_AW-1:0] err_addr,
    output wire                         step_valid,
    input  wire                         step_ready,
    output wire [      `SMN_KIND_W-1:0] step_kind,
    output wire [      `SMN_MODE_W-1:0] step_mode,
    output wire [  `SMN_PROG_LEN_W-1:0] step_index,
    output wire                         step_rd0_en,
    output wire [ `SMN_SPAD_LINE_W-1:0] step_rd0_lo,
    output wire [ `SMN_SPAD_LINE_W-1:0] step_rd0_hi,
    output wire                         step_rd1_en,
    output wire [ `SMN_SPAD_LINE_W-1:0] step_rd1_lo,
    output wire [ `SMN_SPAD_LINE_W-1:0] step_rd1_hi,
    output wire                         step_wr_en,
    output wire [ `SMN_SPAD_LINE_W-1:0] step_wr_lo,
    output wire [ `SMN_SPAD_LINE_W-1:0] step_wr_hi,
    output wire                         step_mem_en,
    output wire                         step_mem_write,
    output wire [    `SMN_MEM_LO_W-1:0] step_mem_lo,
    output wire [  `SMN_MEM_LINE_W-1:0] step_mem_hi,
    output wire [      `SMN_AXI_AW-1:0] step_mem_addr,
    output wire [     `SMN_SPAD_AW-1:0] step_spad_addr,
    output wire [ `SMN_ROW_BYTES_W-1:0] step_row_bytes,
    output wire [      `SMN_ROWS_W-1:0] step_rows,
    output wire [    `SMN_STRIDE_W-1:0] step_mem_stride,
    output wire [     `SMN_SPAD_AW-1:0] step_spad_stride,
    output wire [     `SMN_SPAD_AW-1:0] step_x_addr,
    output wire [     `SMN_SPAD_AW-1:0] step_y_addr,
    output wire [     `SMN_SPAD_AW-1:0] step_r_addr,
    output wire [     `SMN_PITCH_W-1:0] step_x_pitch,
    output wire [     `SMN_PITCH_W-1:0] step_y_pitch,
    output wire [     `SMN_PITCH_W-1:0] step_w_pitch,
    output wire [     `SMN_CHUNK_W-1:0] step_k_chunks,
    output wire [     `SMN_CHUNK_W-1:0] step_blocks,
    output wire [     `SMN_TOTAL_W-1:0] step_k_total,
    output wire [     `SMN_TOTAL_W-1:0] step_n_total,
    output wire [`SMN_SUB_BLOCKS_W-1:0] step_sub_blocks,
    output wire [   `SMN_K_LINES_W-1:0] step_k_lines,
    output wire [    `SMN_FACTOR_W-1:0] step_factor,
    output wire [     `SMN_SHIFT_W-1:0] step_shift,
    output wire [     `SMN_SHIFT_W-1:0] step_res_shift,
    output wire [ `SMN_RES_SCALE_W-1:0] step_res_scale,
    output wire                         step_gelu,
    output wire                         step_residual,
    output wire [    `SMN_PARAM_AW-1:0] step_gamma,
    output wire [    `SMN_PARAM_AW-1:0] step_beta,
    output wire                         wt_push,
    input  wire                         wt_room,
    output wire [      `SMN_AXI_AW-1:0] wt_push_addr,
    output wire [    `SMN_WT_TAG_W-1:0] wt_push_tag,
    output wire [     `SMN_CHUNK_W-1:0] wt_push_blocks,
    output wire [`SMN_SUB_BLOCKS_W-1:0] wt_push_sub_blocks,
    output wire [   `SMN_K_LINES_W-1:0] wt_push_k_lines,
    output wire [ `SMN_SUB_LINES_W-1:0] wt_push_sub_lines
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;

  localparam [`SMN_KIND_W-1:0] KIND_LOAD = 4'd0;
  localparam [`SMN_KIND_W-1:0] KIND_STORE = 4'd1;
  localparam [`SMN_KIND_W-1:0] KIND_PARAM = 4'd2;
  localparam [`SMN_KIND_W-1:0] KIND_GEMM = 4'd3;
  localparam [`SMN_KIND_W-1:0] KIND_END = 4'd5;
  localparam [`SMN_KIND_W-1:0] KIND_QK = 4'd6;
  localparam [`SMN_KIND_W-1:0] KIND_AV = 4'd7;
  localparam [`SMN_KIND_W-1:0] KIND_SOFTMAX = 4'd8;
  localparam [`SMN_KIND_W-1:0] KIND_LAYERNORM = 4'd9;

  localparam ST_IDLE = 2'd0;
  localparam ST_CHECK = 2'd1;
  localparam ST_HALT = 2'd2;

  localparam [1:0] REJECT_BAD = 2'd0;
  localparam [1:0] REJECT_UNBUILT = 2'd1;
  localparam [1:0] REJECT_NOFIT = 2'd2;

  // instruction words
  wire [31:0] word[0:15];
  genvar w;
  generate
    for (w = 0; w < 16; w = w + 1) begin : g_word
      assign word[w] = instr_data[32*w+:32];
    end
  endgenerate

  reg [1:0] state_reg;

  // checks
  wire check_done;
  wire [`SMN_KIND_W-1:0] kind;
  wire bad;
  wire unbuilt;
  wire nofit;
  wire [`SMN_ROWS_W-1:0] rows;
  wire [`SMN_CHUNK_W-1:0] k_chunks;
  wire [`SMN_CHUNK_W-1:0] blocks;
  wire [`SMN_TOTAL_W-1:0] k_total;
  wire [`SMN_TOTAL_W-1:0] n_total;
  wire [`SMN_K_LINES_W-1:0] k_lines;
  wire [`SMN_SUB_LINES_W-1:0] sub_lines;
  wire [`SMN_SPAD_LINE_W-1:0] rd0_lo;
  wire [`SMN_SPAD_LINE_W-1:0] rd0_hi;
  wire [`SMN_SPAD_LINE_W-1:0] rd1_lo;
  wire [`SMN_SPAD_LINE_W-1:0] rd1_hi;
  wire [`SMN_SPAD_LINE_W-1:0] wr_lo;
  wire [`SMN_SPAD_LINE_W-1:0] wr_hi;
  wire [`SMN_MEM_LO_W-1:0] mem_lo;
  wire [`SMN_MEM_LINE_W-1:0] mem_hi;

  smn_cmdproc_check #(
      .NUM_PE       (NUM_PE),
      .PE_MULTS     (PE_MULTS),
      .SPAD_DEPTH   (SPAD_DEPTH),
      .HAS_SOFTMAX  (HAS_SOFTMAX),
      .HAS_LAYERNORM(HAS_LAYERNORM)
  ) u_check (
      .clk       (clk),
      .run       (state_reg == ST_CHECK),
      .instr_data(instr_data),
      .seq_len   (seq_len),
      .hidden    (hidden),
      .heads     (heads),
      .done      (check_done),
      .kind      (kind),
      .bad       (bad),
      .unbuilt   (unbuilt),
      .nofit     (nofit),
      .rows      (rows),
      .k_chunks  (k_chunks),
      .blocks    (blocks),
      .k_total   (k_total),
      .n_total   (n_total),
      .k_lines   (k_lines),
      .sub_lines (sub_lines),
      .rd0_lo    (rd0_lo),
      .rd0_hi    (rd0_hi),
      .rd1_lo    (rd1_lo),
      .rd1_hi    (rd1_hi),
      .wr_lo     (wr_lo),
      .wr_hi     (wr_hi),
      .mem_lo    (mem_lo),
      .mem_hi    (mem_hi)
  );

  // control
  reg err_valid_reg;
  reg [1:0] err_reason_reg;
  reg [AW-1:0] err_addr_reg;
  reg instr_ready_reg;
  reg end_seen_reg;

  // step slot
  reg slot_valid_reg;
  reg [`SMN_KIND_W-1:0] slot_kind_reg;
  reg [`SMN_MODE_W-1:0] slot_mode_reg;
  reg [`SMN_PROG_LEN_W-1:0] slot_index_reg;
  reg slot_rd0_en_reg;
  reg [`SMN_SPAD_LINE_W-1:0] slot_rd0_lo_reg;
  reg [`SMN_SPAD_LINE_W-1:0] slot_rd0_hi_reg;
  reg slot_rd1_en_reg;
  reg [`SMN_SPAD_LINE_W-1:0] slot_rd1_lo_reg;
  reg [`SMN_SPAD_LINE_W-1:0] slot_rd1_hi_reg;
  reg slot_wr_en_reg;
  reg [`SMN_SPAD_LINE_W-1:0] slot_wr_lo_reg;
  reg [`SMN_SPAD_LINE_W-1:0] slot_wr_hi_reg;
  reg slot_mem_en_reg;
  reg slot_mem_write_reg;
  reg [`SMN_MEM_LO_W-1:0] slot_mem_lo_reg;
  reg [`SMN_MEM_LINE_W-1:0] slot_mem_hi_reg;
  reg [AW-1:0] slot_mem_addr_reg;
  reg [`SMN_ROWS_W-1:0] slot_rows_reg;
  reg [`SMN_STRIDE_W-1:0] slot_mem_stride_reg;
  reg [SAW-1:0] slot_spad_stride_reg;
  reg [SAW-1:0] slot_x_addr_reg;
  reg [SAW-1:0] slot_y_addr_reg;
  reg [SAW-1:0] slot_r_addr_reg;
  reg [`SMN_PITCH_W-1:0] slot_x_pitch_reg;
  reg [`SMN_PITCH_W-1:0] slot_y_pitch_reg;
  reg [`SMN_PITCH_W-1:0] slot_w_pitch_reg;
  reg [`SMN_CHUNK_W-1:0] slot_k_chunks_reg;
  reg [`SMN_CHUNK_W-1:0] slot_blocks_reg;
  reg [`SMN_TOTAL_W-1:0] slot_k_total_reg;
  reg [`SMN_TOTAL_W-1:0] slot_n_total_reg;
  reg [`SMN_SUB_BLOCKS_W-1:0] slot_sub_blocks_reg;
  reg [`SMN_K_LINES_W-1:0] slot_k_lines_reg;
  reg [`SMN_FACTOR_W-1:0] slot_factor_reg;
  reg [`SMN_SHIFT_W-1:0] slot_shift_reg;
  reg [`SMN_SHIFT_W-1:0] slot_res_shift_reg;
  reg [`SMN_RES_SCALE_W-1:0] slot_res_scale_reg;
  reg slot_gelu_reg;
  reg slot_residual_reg;
  reg [`SMN_PARAM_AW-1:0] slot_beta_reg;

  // weight record, the rest of it is read from the slot, which holds still
  // in the cycle of the push
  reg wt_push_reg;
  reg [`SMN_WT_TAG_W-1:0] wt_tag_reg;
  reg [`SMN_SUB_LINES_W-1:0] wt_sub_lines_reg;

  wire rejected = bad || unbuilt || nofit;
  wire emit_go = check_done && !rejected && !slot_valid_reg && ((kind != KIND_GEMM) || wt_room);
  wire [1:0] reject_reason = bad ? REJECT_BAD : unbuilt ? REJECT_UNBUILT : REJECT_NOFIT;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg       <= ST_IDLE;
      err_valid_reg   <= 1'b0;
      instr_ready_reg <= 1'b0;
      end_seen_reg    <= 1'b0;
      wt_push_reg     <= 1'b0;
    end else begin
      err_valid_reg   <= 1'b0;
      instr_ready_reg <= 1'b0;
      end_seen_reg    <= 1'b0;
      wt_push_reg     <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (instr_valid && !instr_ready_reg) begin
            state_reg <= ST_CHECK;
          end else if (instr_end) begin
            // the program ran out without an END
            err_valid_reg  <= 1'b1;
            err_reason_reg <= REJECT_BAD;
            err_addr_reg   <= instr_addr;
            state_reg      <= ST_HALT;
          end
        end
        ST_CHECK: begin
          if (check_done && rejected) begin
            err_valid_reg  <= 1'b1;
            err_reason_reg <= reject_reason;
            err_addr_reg   <= instr_addr;
            state_reg      <= ST_HALT;
          end else if (emit_go) begin
            instr_ready_reg <= 1'b1;
            wt_push_reg     <= kind == KIND_GEMM;
            if (kind == KIND_END) begin
              end_seen_reg <= 1'b1;
              state_reg    <= ST_HALT;
            end else begin
              state_reg <= ST_IDLE;
            end
          end
        end
        default: begin
        end
      endcase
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
      slot_kind_reg <= kind;
      slot_mode_reg <= (kind == KIND_QK) ? `SMN_MODE_QK : (kind == KIND_AV) ? `SMN_MODE_AV : `SMN_MODE_8X4;
      slot_index_reg <= instr_index;
      slot_rd0_lo_reg <= rd0_lo;
      slot_rd0_hi_reg <= rd0_hi;
      slot_rd1_lo_reg <= rd1_lo;
      slot_rd1_hi_reg <= rd1_hi;
      slot_wr_lo_reg <= wr_lo;
      slot_wr_hi_reg <= wr_hi;
      slot_mem_lo_reg <= mem_lo;
      slot_mem_hi_reg <= mem_hi;
      slot_mem_addr_reg <= {word[2][7:0], word[1]};
      slot_rows_reg <= rows;
      slot_mem_stride_reg <= word[5];
      slot_spad_stride_reg <= word[6][SAW-1:0];
      slot_rd0_en_reg <= 1'b0;
      slot_rd1_en_reg <= 1'b0;
      slot_wr_en_reg <= 1'b0;
      slot_mem_en_reg <= 1'b0;
      slot_mem_write_reg <= 1'b0;
      case (kind)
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
          slot_mem_stride_reg  <= 32'd0;
          slot_spad_stride_reg <= {SAW{1'b0}};
          slot_wr_en_reg       <= 1'b1;
          slot_mem_en_reg      <= 1'b1;
        end
        KIND_GEMM: begin
          slot_rd0_en_reg <= 1'b1;
          slot_rd1_en_reg <= word[0][8+`SMN_FLAG_GELU] || word[0][8+`SMN_FLAG_RESIDUAL];
          slot_wr_en_reg  <= 1'b1;
        end
        KIND_QK, KIND_AV, KIND_SOFTMAX, KIND_LAYERNORM: begin
          slot_rd0_en_reg <= 1'b1;
          slot_rd1_en_reg <= 1'b1;
          slot_wr_en_reg  <= 1'b1;
        end
        default: begin
        end
      endcase
      slot_x_addr_reg     <= word[3][SAW-1:0];
      slot_y_addr_reg     <= word[4][SAW-1:0];
      slot_r_addr_reg     <= word[5][SAW-1:0];
      slot_x_pitch_reg    <= word[7][15:0];
      slot_y_pitch_reg    <= word[7][31:16];
      slot_w_pitch_reg    <= (kind == KIND_QK) ? word[7][15:0] : word[7][31:16];
      slot_k_chunks_reg   <= k_chunks;
      slot_blocks_reg     <= blocks;
      slot_k_total_reg    <= k_total;
      slot_n_total_reg    <= n_total;
      slot_sub_blocks_reg <= word[10][7:0];
      slot_k_lines_reg    <= k_lines;
      slot_factor_reg     <= word[8];
      slot_shift_reg      <= word[9][5:0];
      slot_res_shift_reg  <= word[9][13:8];
      slot_res_scale_reg  <= word[9][23:16];
      slot_gelu_reg       <= word[0][8+`SMN_FLAG_GELU] && (kind == KIND_GEMM);
      slot_residual_reg   <= word[0][8+`SMN_FLAG_RESIDUAL] && (kind == KIND_GEMM);
      slot_beta_reg       <= word[6][13:0];
      wt_tag_reg          <= word[2][31:16];
      wt_sub_lines_reg    <= sub_lines;
    end
  end

  // The rejection is registered as its reason, since the code bits that the
  // reasons share would never change.
  reg [`SMN_CODE_W-1:0] reject_code;
  always @(*) begin
    case (err_reason_reg)
      REJECT_UNBUILT: reject_code = `SMN_EV_NOT_BUILT;
      REJECT_NOFIT: reject_code = `SMN_EV_NO_FIT;
      default: reject_code = `SMN_EV_BAD_INSTR;
    endcase
  end

  // fields that share their instruction word with another slot field
  wire [SAW-1:0] slot_spad_addr = (slot_kind_reg == KIND_PARAM) ? {1'b1, 6'd0, slot_x_addr_reg[13:0]}
                                                                : slot_x_addr_reg;

  assign instr_ready        = instr_ready_reg;
  assign end_seen           = end_seen_reg;
  assign err_valid          = err_valid_reg;
  assign err_code           = reject_code;
  assign err_addr           = err_addr_reg;

  assign step_valid         = slot_valid_reg;
  assign step_kind          = slot_kind_reg;
  assign step_mode          = slot_mode_reg;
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
  assign step_spad_addr     = slot_spad_addr;
  assign step_row_bytes     = slot_y_addr_reg[`SMN_ROW_BYTES_W-1:0];
  assign step_rows          = slot_rows_reg;
  assign step_mem_stride    = slot_mem_stride_reg;
  assign step_spad_stride   = slot_spad_stride_reg;
  assign step_x_addr        = slot_x_addr_reg;
  assign step_y_addr        = slot_y_addr_reg;
  assign step_r_addr        = slot_r_addr_reg;
  assign step_x_pitch       = slot_x_pitch_reg;
  assign step_y_pitch       = slot_y_pitch_reg;
  assign step_w_pitch       = slot_w_pitch_reg;
  assign step_k_chunks      = slot_k_chunks_reg;
  assign step_blocks        = slot_blocks_reg;
  assign step_k_total       = slot_k_total_reg;
  assign step_n_total       = slot_n_total_reg;
  assign step_sub_blocks    = slot_sub_blocks_reg;
  assign step_k_lines       = slot_k_lines_reg;
  assign step_factor        = slot_factor_reg;
  assign step_shift         = slot_shift_reg;
  assign step_res_shift     = slot_res_shift_reg;
  assign step_res_scale     = slot_res_scale_reg;
  assign step_gelu          = slot_gelu_reg;
  assign step_residual      = slot_residual_reg;
  assign step_gamma         = slot_r_addr_reg[`SMN_PARAM_AW-1:0];
  assign step_beta          = slot_beta_reg;

  assign wt_push            = wt_push_reg;
  assign wt_push_addr       = slot_mem_addr_reg;
  assign wt_push_tag        = wt_tag_reg;
  assign wt_push_blocks     = slot_blocks_reg;
  assign wt_push_sub_blocks = slot_sub_blocks_reg;
  assign wt_push_k_lines    = slot_k_lines_reg;
  assign wt_push_sub_lines  = wt_sub_lines_reg;

endmodule
