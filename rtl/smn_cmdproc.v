`include "smn_defs.vh"

module smn_cmdproc #(
    parameter NUM_PE        = 32,
    parameter PE_MULTS      = 32,
    parameter SPAD_DEPTH    = 2048,
    parameter HAS_SOFTMAX   = 0,
    parameter HAS_LAYERNORM = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         job_start,
    input  wire [       `SMN_TAG_W-1:0] job_tag,
    input  wire [      `SMN_AXI_AW-1:0] job_prog_addr,
    input  wire [  `SMN_PROG_LEN_W-1:0] job_prog_len,
    input  wire [       `SMN_SEQ_W-1:0] job_seq_len,
    input  wire [    `SMN_HIDDEN_W-1:0] job_hidden,
    input  wire [     `SMN_HEADS_W-1:0] job_heads,
    input  wire [       `SMN_FFN_W-1:0] job_ffn,
    input  wire [      `SMN_MASK_W-1:0] job_mask,
    output wire                         job_end,
    input  wire                         job_restart,
    // the top level fixes this name, which is also a C library symbol
    /* verilator lint_off SYMRSVDWORD */
    input  wire                         abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                         idle,
    output wire                         gemm_active,
    output wire                         pf_req_valid,
    input  wire                         pf_req_ready,
    output wire [      `SMN_AXI_AW-1:0] pf_req_addr,
    output wire [                  3:0] pf_req_beats,
    input  wire                         pf_rsp_valid,
    input  wire [      `SMN_AXI_DW-1:0] pf_rsp_data,
    input  wire                         pf_rsp_last,
    input  wire                         pf_rsp_err,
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
    input  wire                         wt_done,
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
    input  wire                         tc_loaded,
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
    output wire                         ev_valid,
    input  wire                         ev_ready,
    output wire [      `SMN_CODE_W-1:0] ev_code,
    output wire [      `SMN_UNIT_W-1:0] ev_unit,
    output wire [      `SMN_AXI_AW-1:0] ev_addr
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam LEN_W = `SMN_PROG_LEN_W;

  // the softmax unit takes the mask from the command queue, and the feed-forward
  // width is carried by each GEMM
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMN_TAG_W-1:0] unused_tag = job_tag;
  wire [`SMN_FFN_W-1:0] unused_ffn = job_ffn;
  wire [`SMN_MASK_W-1:0] unused_mask = job_mask;
  wire unused_wt_done = wt_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // job state
  reg run_reg;
  reg loaded_reg;
  reg launch_reg;
  reg halted_reg;
  reg job_end_reg;
  reg [AW-1:0] prog_addr_reg;
  reg [LEN_W-1:0] prog_len_reg;
  reg [`SMN_SEQ_W-1:0] seq_len_reg;
  reg [`SMN_HIDDEN_W-1:0] hidden_reg;
  reg [`SMN_HEADS_W-1:0] heads_reg;
  reg [LEN_W-1:0] checkpoint_reg;

  wire launch = launch_reg && !abort;
  wire flush = abort || launch;

  // fetch
  wire instr_valid;
  wire instr_ready;
  wire [`SMN_INSTR_W-1:0] instr_data;
  wire [LEN_W-1:0] instr_index;
  wire [AW-1:0] instr_addr;
  wire instr_end;
  wire fetch_error;
  wire fetch_idle;
  wire end_seen;

  // dispatch
  wire err_valid;
  wire [`SMN_CODE_W-1:0] err_code;
  wire [AW-1:0] err_addr;
  wire fence_fire;
  wire fence_end;
  wire [LEN_W-1:0] fence_index;
  wire dispatch_idle;

  // array step
  wire tile_valid;
  wire tile_ready;
  wire [`SMN_SEQ_W-1:0] tile_rows;
  wire [SAW-1:0] tile_x_addr;
  wire [SAW-1:0] tile_y_addr;
  wire [`SMN_PITCH_W-1:0] tile_x_pitch;
  wire [`SMN_PITCH_W-1:0] tile_y_pitch;
  wire [`SMN_SHIFT_W-1:0] tile_shift;
  wire [`SMN_MODE_W-1:0] tile_mode;
  wire [SAW-1:0] tile_r_addr;
  wire [`SMN_PITCH_W-1:0] tile_w_pitch;
  wire [`SMN_CHUNK_W-1:0] tile_k_chunks;
  wire [`SMN_CHUNK_W-1:0] tile_blocks;
  wire [`SMN_TOTAL_W-1:0] tile_k_total;
  wire [`SMN_TOTAL_W-1:0] tile_n_total;
  wire [`SMN_SUB_BLOCKS_W-1:0] tile_sub_blocks;
  wire [`SMN_K_LINES_W-1:0] tile_k_lines;
  wire [`SMN_FACTOR_W-1:0] tile_factor;
  wire [`SMN_SHIFT_W-1:0] tile_res_shift;
  wire [`SMN_RES_SCALE_W-1:0] tile_res_scale;
  wire tile_gelu;
  wire tile_residual;

  // tile sequencer
  wire tc_release;
  wire tc_half;
  wire tile_done;
  wire tile_idle;
  wire [1:0] half_ready;
  wire [`SMN_SUB_BLOCKS_W-1:0] half_ok0;
  wire [`SMN_SUB_BLOCKS_W-1:0] half_ok1;
  wire half_consume;
  wire half_consume_half;

  // job control
  reg abort_seen_reg;
  reg end_check_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      loaded_reg     <= 1'b0;
      launch_reg     <= 1'b0;
      halted_reg     <= 1'b0;
      job_end_reg    <= 1'b0;
      abort_seen_reg <= 1'b0;
      end_check_reg  <= 1'b0;
    end else begin
      job_end_reg <= 1'b0;
      abort_seen_reg <= abort;
      end_check_reg <= job_end_reg;
      if (job_start) begin
        loaded_reg     <= 1'b1;
        launch_reg     <= 1'b1;
        prog_addr_reg  <= job_prog_addr;
        prog_len_reg   <= job_prog_len;
        seq_len_reg    <= job_seq_len;
        hidden_reg     <= job_hidden;
        heads_reg      <= job_heads;
        checkpoint_reg <= {LEN_W{1'b0}};
      end else if (job_restart && loaded_reg) begin
        launch_reg <= 1'b1;
      end else if (launch || abort) begin
        // an abort in the cycle after job_start belongs to that job, which
        // then runs again only after job_restart
        launch_reg <= 1'b0;
      end

      // a job-final event is never retried, so a later restart is not ours
      if (abort) begin
        run_reg <= 1'b0;
        if (halted_reg) begin
          loaded_reg <= 1'b0;
        end
      end else if (launch) begin
        run_reg <= 1'b1;
      end

      // a drain that ends without a restart retired the job, so a restart
      // after the next descriptor fetch fails must not rerun this program
      if (abort_seen_reg && !abort && !job_restart) begin
        loaded_reg <= 1'b0;
      end

      if (flush) begin
        halted_reg <= 1'b0;
      end else if (err_valid) begin
        halted_reg <= 1'b1;
      end

      // a fault that meets job_end at the error manager still drains and
      // retries, so the program stays loaded until the cycle after job_end
      // shows that no abort followed
      if (end_check_reg && !abort) begin
        loaded_reg <= 1'b0;
      end

      if (fence_fire) begin
        if (fence_end) begin
          job_end_reg <= 1'b1;
          run_reg     <= 1'b0;
        end else begin
          checkpoint_reg <= fence_index + 1'b1;
        end
      end
    end
  end

  smn_cmdproc_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (abort),
      .start       (launch),
      .start_addr  (prog_addr_reg + {{(AW - LEN_W - 6) {1'b0}}, checkpoint_reg, 6'd0}),
      .start_count (prog_len_reg - checkpoint_reg),
      .start_index (checkpoint_reg),
      .stop        (end_seen),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req_addr (pf_req_addr),
      .pf_req_beats(pf_req_beats),
      .pf_rsp_valid(pf_rsp_valid),
      .pf_rsp_data (pf_rsp_data),
      .pf_rsp_last (pf_rsp_last),
      .pf_rsp_err  (pf_rsp_err),
      .instr_valid (instr_valid),
      .instr_ready (instr_ready),
      .instr_data  (instr_data),
      .instr_index (instr_index),
      .instr_addr  (instr_addr),
      .instr_end   (instr_end),
      .fetch_error (fetch_error),
      .fetch_idle  (fetch_idle)
  );

  smn_cmdproc_dispatch #(
      .NUM_PE       (NUM_PE),
      .PE_MULTS     (PE_MULTS),
      .SPAD_DEPTH   (SPAD_DEPTH),
      .HAS_SOFTMAX  (HAS_SOFTMAX),
      .HAS_LAYERNORM(HAS_LAYERNORM)
  ) u_dispatch (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .cancel           (abort),
      .run              (run_reg),
      .halted           (halted_reg),
      .seq_len          (seq_len_reg),
      .hidden           (hidden_reg),
      .heads            (heads_reg),
      .instr_valid      (instr_valid),
      .instr_ready      (instr_ready),
      .instr_data       (instr_data),
      .instr_index      (instr_index),
      .instr_addr       (instr_addr),
      .instr_end        (instr_end),
      .end_seen         (end_seen),
      .err_valid        (err_valid),
      .err_code         (err_code),
      .err_addr         (err_addr),
      .fetch_idle       (fetch_idle),
      .fetch_error      (fetch_error),
      .fence_fire       (fence_fire),
      .fence_end        (fence_end),
      .fence_index      (fence_index),
      .idle             (dispatch_idle),
      .ld_valid         (ld_valid),
      .ld_ready         (ld_ready),
      .ld_mem_addr      (ld_mem_addr),
      .ld_spad_addr     (ld_spad_addr),
      .ld_row_bytes     (ld_row_bytes),
      .ld_rows          (ld_rows),
      .ld_mem_stride    (ld_mem_stride),
      .ld_spad_stride   (ld_spad_stride),
      .ld_done          (ld_done),
      .st_valid         (st_valid),
      .st_ready         (st_ready),
      .st_mem_addr      (st_mem_addr),
      .st_spad_addr     (st_spad_addr),
      .st_row_bytes     (st_row_bytes),
      .st_rows          (st_rows),
      .st_mem_stride    (st_mem_stride),
      .st_spad_stride   (st_spad_stride),
      .st_read_done     (st_read_done),
      .st_done          (st_done),
      .wt_valid         (wt_valid),
      .wt_ready         (wt_ready),
      .wt_mem_addr      (wt_mem_addr),
      .wt_spad_addr     (wt_spad_addr),
      .wt_payload_bytes (wt_payload_bytes),
      .wt_blocks        (wt_blocks),
      .wt_tag           (wt_tag),
      .wt_first_block   (wt_first_block),
      .wt_block_ok      (wt_block_ok),
      .sx_valid         (sx_valid),
      .sx_ready         (sx_ready),
      .sx_src_addr      (sx_src_addr),
      .sx_dst_addr      (sx_dst_addr),
      .sx_src_pitch     (sx_src_pitch),
      .sx_dst_pitch     (sx_dst_pitch),
      .sx_rows          (sx_rows),
      .sx_keys          (sx_keys),
      .sx_done          (sx_done),
      .ln_valid         (ln_valid),
      .ln_ready         (ln_ready),
      .ln_src_addr      (ln_src_addr),
      .ln_dst_addr      (ln_dst_addr),
      .ln_src_pitch     (ln_src_pitch),
      .ln_dst_pitch     (ln_dst_pitch),
      .ln_rows          (ln_rows),
      .ln_hidden        (ln_hidden),
      .ln_gamma         (ln_gamma),
      .ln_beta          (ln_beta),
      .ln_shift         (ln_shift),
      .ln_done          (ln_done),
      .tile_valid       (tile_valid),
      .tile_ready       (tile_ready),
      .tile_mode        (tile_mode),
      .tile_rows        (tile_rows),
      .tile_x_addr      (tile_x_addr),
      .tile_y_addr      (tile_y_addr),
      .tile_r_addr      (tile_r_addr),
      .tile_x_pitch     (tile_x_pitch),
      .tile_y_pitch     (tile_y_pitch),
      .tile_w_pitch     (tile_w_pitch),
      .tile_k_chunks    (tile_k_chunks),
      .tile_blocks      (tile_blocks),
      .tile_k_total     (tile_k_total),
      .tile_n_total     (tile_n_total),
      .tile_sub_blocks  (tile_sub_blocks),
      .tile_k_lines     (tile_k_lines),
      .tile_factor      (tile_factor),
      .tile_shift       (tile_shift),
      .tile_res_shift   (tile_res_shift),
      .tile_res_scale   (tile_res_scale),
      .tile_gelu        (tile_gelu),
      .tile_residual    (tile_residual),
      .tile_done        (tile_done),
      .tile_idle        (tile_idle),
      .half_ready       (half_ready),
      .half_ok0         (half_ok0),
      .half_ok1         (half_ok1),
      .half_consume     (half_consume),
      .half_consume_half(half_consume_half),
      .tc_fire          (tc_valid && tc_ready),
      .tc_release       (tc_release),
      .tc_half          (tc_half),
      .tc_loaded        (tc_loaded)
  );

  smn_tile_seq #(
      .NUM_PE  (NUM_PE),
      .PE_MULTS(PE_MULTS)
  ) u_tile_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (flush),
      .step_valid       (tile_valid),
      .step_ready       (tile_ready),
      .step_mode        (tile_mode),
      .step_rows        (tile_rows),
      .step_x_addr      (tile_x_addr),
      .step_y_addr      (tile_y_addr),
      .step_r_addr      (tile_r_addr),
      .step_x_pitch     (tile_x_pitch),
      .step_y_pitch     (tile_y_pitch),
      .step_w_pitch     (tile_w_pitch),
      .step_k_chunks    (tile_k_chunks),
      .step_blocks      (tile_blocks),
      .step_k_total     (tile_k_total),
      .step_n_total     (tile_n_total),
      .step_sub_blocks  (tile_sub_blocks),
      .step_k_lines     (tile_k_lines),
      .step_factor      (tile_factor),
      .step_shift       (tile_shift),
      .step_res_shift   (tile_res_shift),
      .step_res_scale   (tile_res_scale),
      .step_gelu        (tile_gelu),
      .step_residual    (tile_residual),
      .half_ready       (half_ready),
      .half_ok0         (half_ok0),
      .half_ok1         (half_ok1),
      .half_consume     (half_consume),
      .half_consume_half(half_consume_half),
      .tc_valid         (tc_valid),
      .tc_ready         (tc_ready),
      .tc_mode          (tc_mode),
      .tc_bank          (tc_bank),
      .tc_first         (tc_first),
      .tc_last          (tc_last),
      .tc_w_addr        (tc_w_addr),
      .tc_w_pitch       (tc_w_pitch),
      .tc_bias_en       (tc_bias_en),
      .tc_bias_addr     (tc_bias_addr),
      .tc_x_addr        (tc_x_addr),
      .tc_x_pitch       (tc_x_pitch),
      .tc_rows          (tc_rows),
      .tc_rows_valid    (tc_rows_valid),
      .tc_k_valid       (tc_k_valid),
      .tc_n_valid       (tc_n_valid),
      .tc_release       (tc_release),
      .tc_half          (tc_half),
      .rc_valid         (rc_valid),
      .rc_ready         (rc_ready),
      .rc_bank          (rc_bank),
      .rc_mode          (rc_mode),
      .rc_dst_addr      (rc_dst_addr),
      .rc_dst_pitch     (rc_dst_pitch),
      .rc_rows_valid    (rc_rows_valid),
      .rc_cols_valid    (rc_cols_valid),
      .rc_factor        (rc_factor),
      .rc_shift         (rc_shift),
      .rc_gelu          (rc_gelu),
      .rc_gelu_load     (rc_gelu_load),
      .rc_residual      (rc_residual),
      .rc_res_addr      (rc_res_addr),
      .rc_res_scale     (rc_res_scale),
      .rc_res_shift     (rc_res_shift),
      .rq_pass_done     (rq_pass_done && run_reg),
      .step_done        (tile_done),
      .gemm_active      (gemm_active),
      .idle             (tile_idle)
  );

  // an event is shown in the cycle it is found and held until the error
  // manager takes it, through an abort
  reg ev_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_held_reg <= 1'b0;
    end else begin
      ev_held_reg <= ev_valid && !ev_ready;
    end
  end

  assign ev_valid = err_valid || ev_held_reg;
  assign ev_code = err_code;
  assign ev_unit = `SMN_UNIT_CMDPROC;
  assign ev_addr = err_addr;

  assign job_end = job_end_reg;
  assign idle = !run_reg && !launch_reg && fetch_idle && tile_idle && dispatch_idle && !ev_held_reg;

endmodule
