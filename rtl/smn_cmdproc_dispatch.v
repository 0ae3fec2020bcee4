`include "smn_defs.vh"

module smn_cmdproc_dispatch #(
    parameter NUM_PE        = 32,
    parameter PE_MULTS      = 32,
    parameter SPAD_DEPTH    = 2048,
    parameter HAS_SOFTMAX   = 0,
    parameter HAS_LAYERNORM = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    input  wire                         cancel,
    input  wire                         run,
    input  wire                         halted,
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
    input  wire                         fetch_idle,
    input  wire                         fetch_error,
    output wire                         fence_fire,
    output wire                         fence_end,
    output wire [  `SMN_PROG_LEN_W-1:0] fence_index,
    output wire                         idle,
    output wire                         ld_valid,
    input  wire                         ld_ready,
    output wire [      `SMN_AXI_AW-1:0] ld_mem_addr,
    output wire [     `SMN_SPAD_AW-1:0] ld_spad_addr,
    output wire [ `SMN_ROW_BYTES_W-1:0] ld_row_bytes,
    output wire [      `SMN_ROWS_W-1:0] ld_rows,
    output wire [    `SMN_STRIDE_W-1:0] ld_mem_stride,
    output wire [     `SMN_SPAD_AW-1:0] ld_spad_stride,
    input  wire                         ld_done,
    output wire                         st_valid,
    input  wire                         st_ready,
    output wire [      `SMN_AXI_AW-1:0] st_mem_addr,
    output wire [     `SMN_SPAD_AW-1:0] st_spad_addr,
    output wire [ `SMN_ROW_BYTES_W-1:0] st_row_bytes,
    output wire [      `SMN_ROWS_W-1:0] st_rows,
    output wire [    `SMN_STRIDE_W-1:0] st_mem_stride,
    output wire [     `SMN_SPAD_AW-1:0] st_spad_stride,
    input  wire                         st_read_done,
    input  wire                         st_done,
    output wire                         wt_valid,
    input  wire                         wt_ready,
    output wire [      `SMN_AXI_AW-1:0] wt_mem_addr,
    output wire [     `SMN_SPAD_AW-1:0] wt_spad_addr,
    output wire [   `SMN_PAYLOAD_W-1:0] wt_payload_bytes,
    output wire [`SMN_SUB_BLOCKS_W-1:0] wt_blocks,
    output wire [    `SMN_WT_TAG_W-1:0] wt_tag,
    output wire [                 15:0] wt_first_block,
    input  wire                         wt_block_ok,
    output wire                         sx_valid,
    input  wire                         sx_ready,
    output wire [     `SMN_SPAD_AW-1:0] sx_src_addr,
    output wire [     `SMN_SPAD_AW-1:0] sx_dst_addr,
    output wire [     `SMN_PITCH_W-1:0] sx_src_pitch,
    output wire [     `SMN_PITCH_W-1:0] sx_dst_pitch,
    output wire [       `SMN_SEQ_W-1:0] sx_rows,
    output wire [       `SMN_SEQ_W-1:0] sx_keys,
    input  wire                         sx_done,
    output wire                         ln_valid,
    input  wire                         ln_ready,
    output wire [     `SMN_SPAD_AW-1:0] ln_src_addr,
    output wire [     `SMN_SPAD_AW-1:0] ln_dst_addr,
    output wire [     `SMN_PITCH_W-1:0] ln_src_pitch,
    output wire [     `SMN_PITCH_W-1:0] ln_dst_pitch,
    output wire [       `SMN_SEQ_W-1:0] ln_rows,
    output wire [    `SMN_HIDDEN_W-1:0] ln_hidden,
    output wire [    `SMN_PARAM_AW-1:0] ln_gamma,
    output wire [    `SMN_PARAM_AW-1:0] ln_beta,
    output wire [  `SMN_LN_SHIFT_W-1:0] ln_shift,
    input  wire                         ln_done,
    output wire                         tile_valid,
    input  wire                         tile_ready,
    output wire [      `SMN_MODE_W-1:0] tile_mode,
    output wire [       `SMN_SEQ_W-1:0] tile_rows,
    output wire [     `SMN_SPAD_AW-1:0] tile_x_addr,
    output wire [     `SMN_SPAD_AW-1:0] tile_y_addr,
    output wire [     `SMN_SPAD_AW-1:0] tile_r_addr,
    output wire [     `SMN_PITCH_W-1:0] tile_x_pitch,
    output wire [     `SMN_PITCH_W-1:0] tile_y_pitch,
    output wire [     `SMN_PITCH_W-1:0] tile_w_pitch,
    output wire [     `SMN_CHUNK_W-1:0] tile_k_chunks,
    output wire [     `SMN_CHUNK_W-1:0] tile_blocks,
    output wire [     `SMN_TOTAL_W-1:0] tile_k_total,
    output wire [     `SMN_TOTAL_W-1:0] tile_n_total,
    output wire [`SMN_SUB_BLOCKS_W-1:0] tile_sub_blocks,
    output wire [   `SMN_K_LINES_W-1:0] tile_k_lines,
    output wire [    `SMN_FACTOR_W-1:0] tile_factor,
    output wire [     `SMN_SHIFT_W-1:0] tile_shift,
    output wire [     `SMN_SHIFT_W-1:0] tile_res_shift,
    output wire [ `SMN_RES_SCALE_W-1:0] tile_res_scale,
    output wire                         tile_gelu,
    output wire                         tile_residual,
    input  wire                         tile_done,
    input  wire                         tile_idle,
    output wire [                  1:0] half_ready,
    output wire [`SMN_SUB_BLOCKS_W-1:0] half_ok0,
    output wire [`SMN_SUB_BLOCKS_W-1:0] half_ok1,
    input  wire                         half_consume,
    input  wire                         half_consume_half,
    input  wire                         tc_fire,
    input  wire                         tc_release,
    input  wire                         tc_half,
    input  wire                         tc_loaded
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam LEN_W = `SMN_PROG_LEN_W;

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

  localparam WINDOW = 8;
  localparam PORTS = 6;
  localparam [2:0] PORT_LD = 3'd0;
  localparam [2:0] PORT_ST = 3'd1;
  localparam [2:0] PORT_TILE = 3'd2;
  localparam [2:0] PORT_SX = 3'd3;
  localparam [2:0] PORT_LN = 3'd4;
  localparam [2:0] PORT_FENCE = 3'd5;

  // decoded step
  wire step_valid;
  wire step_ready;
  wire [`SMN_KIND_W-1:0] step_kind;
  wire [`SMN_MODE_W-1:0] step_mode;
  wire [LEN_W-1:0] step_index;
  wire step_rd0_en;
  wire [`SMN_SPAD_LINE_W-1:0] step_rd0_lo;
  wire [`SMN_SPAD_LINE_W-1:0] step_rd0_hi;
  wire step_rd1_en;
  wire [`SMN_SPAD_LINE_W-1:0] step_rd1_lo;
  wire [`SMN_SPAD_LINE_W-1:0] step_rd1_hi;
  wire step_wr_en;
  wire [`SMN_SPAD_LINE_W-1:0] step_wr_lo;
  wire [`SMN_SPAD_LINE_W-1:0] step_wr_hi;
  wire step_mem_en;
  wire step_mem_write;
  wire [`SMN_MEM_LO_W-1:0] step_mem_lo;
  wire [`SMN_MEM_LINE_W-1:0] step_mem_hi;
  wire [AW-1:0] step_mem_addr;
  wire [SAW-1:0] step_spad_addr;
  wire [`SMN_ROW_BYTES_W-1:0] step_row_bytes;
  wire [`SMN_ROWS_W-1:0] step_rows;
  wire [`SMN_STRIDE_W-1:0] step_mem_stride;
  wire [SAW-1:0] step_spad_stride;
  wire [SAW-1:0] step_x_addr;
  wire [SAW-1:0] step_y_addr;
  wire [SAW-1:0] step_r_addr;
  wire [`SMN_PITCH_W-1:0] step_x_pitch;
  wire [`SMN_PITCH_W-1:0] step_y_pitch;
  wire [`SMN_PITCH_W-1:0] step_w_pitch;
  wire [`SMN_CHUNK_W-1:0] step_k_chunks;
  wire [`SMN_CHUNK_W-1:0] step_blocks;
  wire [`SMN_TOTAL_W-1:0] step_k_total;
  wire [`SMN_TOTAL_W-1:0] step_n_total;
  wire [`SMN_SUB_BLOCKS_W-1:0] step_sub_blocks;
  wire [`SMN_K_LINES_W-1:0] step_k_lines;
  wire [`SMN_FACTOR_W-1:0] step_factor;
  wire [`SMN_SHIFT_W-1:0] step_shift;
  wire [`SMN_SHIFT_W-1:0] step_res_shift;
  wire [`SMN_RES_SCALE_W-1:0] step_res_scale;
  wire step_gelu;
  wire step_residual;
  wire [`SMN_PARAM_AW-1:0] step_gamma;
  wire [`SMN_PARAM_AW-1:0] step_beta;

  // weight records
  wire wt_push;
  wire wt_room;
  wire [AW-1:0] wt_push_addr;
  wire [`SMN_WT_TAG_W-1:0] wt_push_tag;
  wire [`SMN_CHUNK_W-1:0] wt_push_blocks;
  wire [`SMN_SUB_BLOCKS_W-1:0] wt_push_sub_blocks;
  wire [`SMN_K_LINES_W-1:0] wt_push_k_lines;
  wire [`SMN_SUB_LINES_W-1:0] wt_push_sub_lines;
  wire wtload_idle;

  // window
  wire sb_room;
  wire [2:0] enter_slot;
  wire sb_empty;
  wire [PORTS-1:0] port_start;
  wire [PORTS-1:0] head_go;
  wire [3*PORTS-1:0] head_slot;
  wire half_load;
  wire half_load_half;
  wire [`SMN_SUB_BLOCKS_W-1:0] half_load_blocks;
  wire half_load_first;
  wire first_loaded;
  wire [1:0] half_empty;
  wire halves_idle;

  // window entry, in program order
  reg [2:0] step_port;
  always @(*) begin
    case (step_kind)
      KIND_LOAD, KIND_PARAM: step_port = PORT_LD;
      KIND_STORE: step_port = PORT_ST;
      KIND_GEMM, KIND_QK, KIND_AV: step_port = PORT_TILE;
      KIND_SOFTMAX: step_port = PORT_SX;
      KIND_LAYERNORM: step_port = PORT_LN;
      KIND_BOUNDARY, KIND_END: step_port = PORT_FENCE;
      default: step_port = PORT_FENCE;
    endcase
  end

  wire enter = step_valid && sb_room && run && !cancel;
  assign step_ready = enter;

  // step fields, one record per window entry
  localparam XFER_W = AW + SAW + `SMN_ROW_BYTES_W + `SMN_ROWS_W + `SMN_STRIDE_W + SAW;
  localparam ROW_W = `SMN_SEQ_W + 2 * SAW + 2 * `SMN_PITCH_W;
  localparam LOOP_W = `SMN_MODE_W + SAW + `SMN_PITCH_W + 2 * `SMN_CHUNK_W + 2 * `SMN_TOTAL_W;
  localparam QUANT_W = `SMN_FACTOR_W + 2 * `SMN_SHIFT_W + `SMN_RES_SCALE_W + 1 + 1;
  localparam GEMM_W = LOOP_W + `SMN_SUB_BLOCKS_W + `SMN_K_LINES_W + QUANT_W;
  localparam NORM_W = `SMN_LN_SHIFT_W + 2 * `SMN_PARAM_AW;
  localparam FENCE_W = LEN_W + 1;

  reg [XFER_W-1:0] xfer_reg[0:WINDOW-1];
  reg [ROW_W-1:0] row_reg[0:WINDOW-1];
  reg [GEMM_W-1:0] gemm_reg[0:WINDOW-1];
  reg [NORM_W-1:0] norm_reg[0:WINDOW-1];
  reg [FENCE_W-1:0] fence_reg[0:WINDOW-1];

  wire enter_xfer = enter && (step_port == PORT_LD || step_port == PORT_ST);
  wire enter_row = enter && (step_port == PORT_TILE || step_port == PORT_SX || step_port == PORT_LN);

  always @(posedge clk) begin
    if (enter_xfer) begin
      xfer_reg[enter_slot] <= {
        step_mem_addr, step_spad_addr, step_row_bytes, step_rows, step_mem_stride, step_spad_stride
      };
    end
    if (enter_row) begin
      row_reg[enter_slot] <= {
        step_rows[`SMN_SEQ_W-1:0], step_x_addr, step_y_addr, step_x_pitch, step_y_pitch
      };
    end
    if (enter && (step_port == PORT_TILE)) begin
      gemm_reg[enter_slot] <= {
        step_mode,
        step_r_addr,
        step_w_pitch,
        step_k_chunks,
        step_blocks,
        step_k_total,
        step_n_total,
        step_sub_blocks,
        step_k_lines,
        step_factor,
        step_shift,
        step_res_shift,
        step_res_scale,
        step_gelu,
        step_residual
      };
    end
    if (enter && (step_port == PORT_LN)) begin
      norm_reg[enter_slot] <= {step_shift, step_gamma, step_beta};
    end
    if (enter && (step_port == PORT_FENCE)) begin
      fence_reg[enter_slot] <= {step_kind == KIND_END, step_index};
    end
  end

  wire [2:0] ld_slot = head_slot[3*PORT_LD+:3];
  wire [2:0] st_slot = head_slot[3*PORT_ST+:3];
  wire [2:0] tile_slot = head_slot[3*PORT_TILE+:3];
  wire [2:0] sx_slot = head_slot[3*PORT_SX+:3];
  wire [2:0] ln_slot = head_slot[3*PORT_LN+:3];
  wire [2:0] fence_slot = head_slot[3*PORT_FENCE+:3];

  // array step
  assign {tile_rows, tile_x_addr, tile_y_addr, tile_x_pitch, tile_y_pitch} = row_reg[tile_slot];
  assign {tile_mode, tile_r_addr, tile_w_pitch, tile_k_chunks, tile_blocks, tile_k_total, tile_n_total,
          tile_sub_blocks, tile_k_lines, tile_factor, tile_shift, tile_res_shift, tile_res_scale,
          tile_gelu, tile_residual} = gemm_reg[tile_slot];

  wire [FENCE_W-1:0] fence_rec = fence_reg[fence_slot];

  // The DMA serves load bursts ahead of weight bursts, so a LOAD waits until
  // every older GEMM has its first sub-stage loaded. A LOAD that ran ahead
  // would otherwise hold up the weights of the GEMM that runs first.
  reg [7:0] gemm_count_reg;
  reg [7:0] first_count_reg;
  reg [7:0] need_reg[0:WINDOW-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gemm_count_reg  <= 8'd0;
      first_count_reg <= 8'd0;
    end else begin
      gemm_count_reg  <= gemm_count_reg + {7'd0, wt_push};
      first_count_reg <= first_count_reg + {7'd0, first_loaded && run};
    end
  end

  always @(posedge clk) begin
    if (enter && (step_port == PORT_LD)) begin
      need_reg[enter_slot] <= gemm_count_reg;
    end
  end

  wire [7:0] ld_weights_gap = need_reg[ld_slot] - first_count_reg;
  wire ld_weights_ok = (ld_weights_gap == 8'd0) || ld_weights_gap[7];

  // a job-final event stops every port, except a DMA or row-step port whose
  // command was already offered, which stays valid until taken or aborted
  reg [3:0] offered_reg;
  wire start_ok = run && !cancel;

  assign fence_end = fence_rec[LEN_W];
  assign fence_index = fence_rec[LEN_W-1:0];

  // a job whose program fetch failed waits at END for its abort, so a
  // retry always finds the job still running
  assign fence_fire = start_ok && !halted && head_go[PORT_FENCE] && tile_idle
                  && (!fence_end || (fetch_idle && !fetch_error && wtload_idle && halves_idle));

  assign ld_valid = start_ok && (!halted || offered_reg[0]) && head_go[PORT_LD] && ld_weights_ok;
  assign st_valid = start_ok && (!halted || offered_reg[1]) && head_go[PORT_ST];
  assign tile_valid = start_ok && !halted && head_go[PORT_TILE];
  assign sx_valid = start_ok && (!halted || offered_reg[2]) && head_go[PORT_SX];
  assign ln_valid = start_ok && (!halted || offered_reg[3]) && head_go[PORT_LN];

  wire ld_fire = ld_valid && ld_ready;
  wire st_fire = st_valid && st_ready;
  wire tile_fire = tile_valid && tile_ready;
  wire sx_fire = sx_valid && sx_ready;
  wire ln_fire = ln_valid && ln_ready;
  assign port_start = {fence_fire, ln_fire, sx_fire, tile_fire, st_fire, ld_fire};

  always @(posedge clk) begin
    if (!rst_n || cancel) begin
      offered_reg <= 4'd0;
    end else begin
      offered_reg <= {
        ln_valid && !ln_ready, sx_valid && !sx_ready, st_valid && !st_ready, ld_valid && !ld_ready
      };
    end
  end

  assign {ld_mem_addr, ld_spad_addr, ld_row_bytes, ld_rows, ld_mem_stride, ld_spad_stride} =
      xfer_reg[ld_slot];
  assign {st_mem_addr, st_spad_addr, st_row_bytes, st_rows, st_mem_stride, st_spad_stride} =
      xfer_reg[st_slot];

  // row steps
  assign {sx_rows, sx_src_addr, sx_dst_addr, sx_src_pitch, sx_dst_pitch} = row_reg[sx_slot];
  assign sx_keys = seq_len;
  assign {ln_rows, ln_src_addr, ln_dst_addr, ln_src_pitch, ln_dst_pitch} = row_reg[ln_slot];
  assign {ln_shift, ln_gamma, ln_beta} = norm_reg[ln_slot];
  assign ln_hidden = hidden;

  smn_cmdproc_decode #(
      .NUM_PE       (NUM_PE),
      .PE_MULTS     (PE_MULTS),
      .SPAD_DEPTH   (SPAD_DEPTH),
      .HAS_SOFTMAX  (HAS_SOFTMAX),
      .HAS_LAYERNORM(HAS_LAYERNORM)
  ) u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (flush),
      .seq_len           (seq_len),
      .hidden            (hidden),
      .heads             (heads),
      .instr_valid       (instr_valid),
      .instr_ready       (instr_ready),
      .instr_data        (instr_data),
      .instr_index       (instr_index),
      .instr_addr        (instr_addr),
      .instr_end         (instr_end),
      .end_seen          (end_seen),
      .err_valid         (err_valid),
      .err_code          (err_code),
      .err_addr          (err_addr),
      .step_valid        (step_valid),
      .step_ready        (step_ready),
      .step_kind         (step_kind),
      .step_mode         (step_mode),
      .step_index        (step_index),
      .step_rd0_en       (step_rd0_en),
      .step_rd0_lo       (step_rd0_lo),
      .step_rd0_hi       (step_rd0_hi),
      .step_rd1_en       (step_rd1_en),
      .step_rd1_lo       (step_rd1_lo),
      .step_rd1_hi       (step_rd1_hi),
      .step_wr_en        (step_wr_en),
      .step_wr_lo        (step_wr_lo),
      .step_wr_hi        (step_wr_hi),
      .step_mem_en       (step_mem_en),
      .step_mem_write    (step_mem_write),
      .step_mem_lo       (step_mem_lo),
      .step_mem_hi       (step_mem_hi),
      .step_mem_addr     (step_mem_addr),
      .step_spad_addr    (step_spad_addr),
      .step_row_bytes    (step_row_bytes),
      .step_rows         (step_rows),
      .step_mem_stride   (step_mem_stride),
      .step_spad_stride  (step_spad_stride),
      .step_x_addr       (step_x_addr),
      .step_y_addr       (step_y_addr),
      .step_r_addr       (step_r_addr),
      .step_x_pitch      (step_x_pitch),
      .step_y_pitch      (step_y_pitch),
      .step_w_pitch      (step_w_pitch),
      .step_k_chunks     (step_k_chunks),
      .step_blocks       (step_blocks),
      .step_k_total      (step_k_total),
      .step_n_total      (step_n_total),
      .step_sub_blocks   (step_sub_blocks),
      .step_k_lines      (step_k_lines),
      .step_factor       (step_factor),
      .step_shift        (step_shift),
      .step_res_shift    (step_res_shift),
      .step_res_scale    (step_res_scale),
      .step_gelu         (step_gelu),
      .step_residual     (step_residual),
      .step_gamma        (step_gamma),
      .step_beta         (step_beta),
      .wt_push           (wt_push),
      .wt_room           (wt_room),
      .wt_push_addr      (wt_push_addr),
      .wt_push_tag       (wt_push_tag),
      .wt_push_blocks    (wt_push_blocks),
      .wt_push_sub_blocks(wt_push_sub_blocks),
      .wt_push_k_lines   (wt_push_k_lines),
      .wt_push_sub_lines (wt_push_sub_lines)
  );

  smn_cmdproc_wtload #(
      .NUM_PE(NUM_PE)
  ) u_wtload (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (flush),
      .push            (wt_push),
      .room            (wt_room),
      .push_addr       (wt_push_addr),
      .push_tag        (wt_push_tag),
      .push_blocks     (wt_push_blocks),
      .push_sub_blocks (wt_push_sub_blocks),
      .push_k_lines    (wt_push_k_lines),
      .push_sub_lines  (wt_push_sub_lines),
      .half_empty      (half_empty),
      .wt_valid        (wt_valid),
      .wt_ready        (wt_ready),
      .wt_mem_addr     (wt_mem_addr),
      .wt_spad_addr    (wt_spad_addr),
      .wt_payload_bytes(wt_payload_bytes),
      .wt_blocks       (wt_blocks),
      .wt_tag          (wt_tag),
      .wt_first_block  (wt_first_block),
      .half_load       (half_load),
      .half_load_half  (half_load_half),
      .half_load_blocks(half_load_blocks),
      .half_load_first (half_load_first),
      .idle            (wtload_idle)
  );

  smn_scoreboard u_scoreboard (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (flush),
      .enter            (enter),
      .enter_port       (step_port),
      .cand_rd0_en      (step_rd0_en),
      .cand_rd0_lo      (step_rd0_lo),
      .cand_rd0_hi      (step_rd0_hi),
      .cand_rd1_en      (step_rd1_en),
      .cand_rd1_lo      (step_rd1_lo),
      .cand_rd1_hi      (step_rd1_hi),
      .cand_wr_en       (step_wr_en),
      .cand_wr_lo       (step_wr_lo),
      .cand_wr_hi       (step_wr_hi),
      .cand_mem_en      (step_mem_en),
      .cand_mem_write   (step_mem_write),
      .cand_mem_lo      (step_mem_lo),
      .cand_mem_hi      (step_mem_hi),
      .room             (sb_room),
      .enter_slot       (enter_slot),
      .empty            (sb_empty),
      .start            (port_start),
      .head_go          (head_go),
      .head_slot        (head_slot),
      .ld_done          (ld_done && run),
      .st_read_done     (st_read_done && run),
      .st_done          (st_done && run),
      .tile_done        (tile_done),
      .sx_done          (sx_done && run),
      .ln_done          (ln_done && run),
      .half_load        (half_load),
      .half_load_half   (half_load_half),
      .half_load_blocks (half_load_blocks),
      .half_load_first  (half_load_first),
      .wt_block_ok      (wt_block_ok && run),
      .half_consume     (half_consume),
      .half_consume_half(half_consume_half),
      .tc_fire          (tc_fire),
      .tc_release       (tc_release),
      .tc_half          (tc_half),
      .tc_loaded        (tc_loaded && run),
      .half_empty       (half_empty),
      .half_ready       (half_ready),
      .half_ok0         (half_ok0),
      .half_ok1         (half_ok1),
      .halves_idle      (halves_idle),
      .first_loaded     (first_loaded)
  );

  assign idle = sb_empty && wtload_idle;

endmodule
