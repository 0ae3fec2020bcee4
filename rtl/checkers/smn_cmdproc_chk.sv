`include "smn_defs.vh"

module smn_cmdproc_chk #(
    parameter NUM_PE   = 32,
    parameter PE_MULTS = 32
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     abort,
    input wire                     idle,
    input wire                     job_end,
    input wire                     ev_valid,
    input wire                     ev_ready,
    input wire [  `SMN_CODE_W-1:0] ev_code,
    input wire [  `SMN_AXI_AW-1:0] ev_addr,
    input wire                     err_valid,
    input wire                     ev_held,
    input wire                     offered,
    input wire                     pf_req_valid,
    input wire                     pf_req_ready,
    input wire [  `SMN_AXI_AW-1:0] pf_req_addr,
    input wire [              3:0] pf_req_beats,
    input wire                     pf_rsp_valid,
    input wire [              6:0] pf_outstanding,
    input wire                     ld_valid,
    input wire                     ld_ready,
    input wire [  `SMN_AXI_AW-1:0] ld_mem_addr,
    input wire [ `SMN_SPAD_AW-1:0] ld_spad_addr,
    input wire [             15:0] ld_rows,
    input wire                     st_valid,
    input wire                     st_ready,
    input wire [  `SMN_AXI_AW-1:0] st_mem_addr,
    input wire [ `SMN_SPAD_AW-1:0] st_spad_addr,
    input wire [             15:0] st_rows,
    input wire                     wt_valid,
    input wire                     wt_ready,
    input wire [  `SMN_AXI_AW-1:0] wt_mem_addr,
    input wire [ `SMN_SPAD_AW-1:0] wt_spad_addr,
    input wire [              7:0] wt_blocks,
    input wire [             15:0] wt_first_block,
    input wire                     wt_block_ok,
    input wire                     tc_valid,
    input wire                     tc_ready,
    input wire                     tc_bank,
    input wire                     tc_first,
    input wire                     tc_last,
    input wire [ `SMN_SPAD_AW-1:0] tc_w_addr,
    input wire [ `SMN_SPAD_AW-1:0] tc_x_addr,
    input wire [`SMN_PSUM_ROW_W:0] tc_rows,
    input wire [`SMN_PSUM_ROW_W:0] tc_rows_valid,
    input wire                     rc_valid,
    input wire                     rc_ready,
    input wire                     rc_bank,
    input wire [ `SMN_SPAD_AW-1:0] rc_dst_addr,
    input wire [`SMN_PSUM_ROW_W:0] rc_rows_valid,
    input wire [              5:0] rc_cols_valid,
    input wire [  `SMN_MODE_W-1:0] tc_mode,
    input wire [              5:0] tc_k_valid,
    input wire [              5:0] tc_n_valid,
    input wire                     tc_bias_en,
    input wire [              2:0] tc_bias_low,
    input wire [              1:0] tc_x_pitch_low,
    input wire                     sx_valid,
    input wire                     sx_ready,
    input wire [ `SMN_SPAD_AW-1:0] sx_src_addr,
    input wire [ `SMN_SPAD_AW-1:0] sx_dst_addr,
    input wire [   `SMN_SEQ_W-1:0] sx_rows,
    input wire                     ln_valid,
    input wire                     ln_ready,
    input wire [ `SMN_SPAD_AW-1:0] ln_src_addr,
    input wire [ `SMN_SPAD_AW-1:0] ln_dst_addr,
    input wire [   `SMN_SEQ_W-1:0] ln_rows,
    input wire                     run,
    input wire                     halted,
    input wire                     fetch_idle,
    input wire                     fetch_error,
    input wire                     sb_empty,
    input wire [              7:0] sb_valid,
    input wire [              7:0] sb_retiring,
    input wire [              1:0] half_empty,
    input wire [              1:0] half_ready,
    input wire [              1:0] bank_busy
);

  localparam PAGE_BEATS = 128;
  localparam [5:0] ELEMENTS = NUM_PE[5:0];
  localparam [5:0] LANES = PE_MULTS[5:0];
  localparam [5:0] HALF_LANES = LANES / 2;

  // command ports hold their fields until taken, unless the job is aborted
  property hold_until_taken(valid, ready, fields);
    @(posedge clk) disable iff (!rst_n || abort) valid && !ready |=> valid && $stable(
        fields
    );
  endproperty

  a_pf_hold :
  assert property (hold_until_taken(pf_req_valid, pf_req_ready, {pf_req_addr, pf_req_beats}))
  else $error("program fetch request changed before it was taken");
  a_ld_hold :
  assert property (hold_until_taken(ld_valid, ld_ready, {ld_mem_addr, ld_spad_addr, ld_rows}))
  else $error("load command changed before it was taken");
  a_st_hold :
  assert property (hold_until_taken(st_valid, st_ready, {st_mem_addr, st_spad_addr, st_rows}))
  else $error("store command changed before it was taken");
  a_wt_hold :
  assert property (hold_until_taken(
      wt_valid, wt_ready, {wt_mem_addr, wt_spad_addr, wt_blocks, wt_first_block}
  ))
  else $error("weight command changed before it was taken");
  a_tc_hold :
  assert property (hold_until_taken(
      tc_valid, tc_ready, {tc_bank, tc_first, tc_last, tc_w_addr, tc_x_addr, tc_rows}
  ))
  else $error("tile command changed before it was taken");
  a_sx_hold :
  assert property (hold_until_taken(sx_valid, sx_ready, {sx_src_addr, sx_dst_addr, sx_rows}))
  else $error("softmax step changed before it was taken");
  a_ln_hold :
  assert property (hold_until_taken(ln_valid, ln_ready, {ln_src_addr, ln_dst_addr, ln_rows}))
  else $error("layer-norm step changed before it was taken");
  a_rc_hold :
  assert property (hold_until_taken(rc_valid, rc_ready, {rc_bank, rc_dst_addr, rc_rows_valid}))
  else $error("requantizer context changed before it was taken");

  // program fetch bursts
  a_pf_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_req_valid |-> (pf_req_beats != 4'd0) && (pf_req_beats <= `SMN_BURST_MAX_BEATS)
                     && (pf_req_addr[4:0] == 5'd0)
                     && ({1'b0, pf_req_addr[11:5]} + {4'd0, pf_req_beats} <= PAGE_BEATS))
  else $error("program fetch burst is misaligned, too long or crosses 4 KiB");

  a_pf_count :
  assert property (@(posedge clk) disable iff (!rst_n) pf_rsp_valid |-> pf_outstanding != 7'd0)
  else $error("program fetch beat returned that was never requested");

  a_pf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pf_outstanding <= 7'd64)
  else $error("more program fetch beats outstanding than the buffer holds");

  // tile commands stream at least eight rows
  a_tc_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> (tc_rows >= `SMN_MIN_PASS_ROWS) && (tc_rows <= `SMN_PSUM_ROWS)
                 && (tc_rows_valid != 0) && (tc_rows_valid <= tc_rows)
                 && ((tc_rows_valid == tc_rows) || (tc_rows == `SMN_MIN_PASS_ROWS)))
  else $error("tile command row counts out of range");

  a_rc_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_valid |-> (rc_rows_valid != 0) && (rc_rows_valid <= `SMN_PSUM_ROWS)
                 && (rc_cols_valid != 0) && (rc_cols_valid <= ELEMENTS))
  else $error("requantizer context row or column count out of range");

  // the array reads words, and biases as whole 8-byte words
  a_tc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> (tc_w_addr[1:0] == 2'b00) && (tc_bias_low == 3'b000)
                 && (tc_x_addr[1:0] == 2'b00) && (tc_x_pitch_low == 2'b00))
  else $error("tile command address not aligned");

  // lane counts of a tile command, and biases only with 8x4 tiles
  a_tc_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> (tc_k_valid != 0) && (tc_n_valid != 0) && (tc_n_valid <= ELEMENTS)
                 && ((tc_mode == `SMN_MODE_8X4) ? (tc_k_valid == LANES) && (tc_n_valid == ELEMENTS)
                                                 : (tc_k_valid <= HALF_LANES) && !tc_bias_en))
  else $error("tile command lane counts do not fit its mode");

  // the dispatch check leaves out retiring entries, so each must be a live step
  a_sb_retire :
  assert property (@(posedge clk) disable iff (!rst_n) (sb_retiring & ~sb_valid) == 8'd0)
  else $error("scoreboard retired an entry that holds no step");

  // weight halves
  a_wt_empty :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    wt_valid |-> half_empty[wt_spad_addr[`SMN_SPAD_GROUP_LSB]])
  else $error("weight sub-stage issued into a half that is not empty");

  a_wt_ok :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    wt_block_ok && run |-> half_ready != 2'b00)
  else $error("weight block passed with no half loading");

  // job control
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid && !ev_ready |=> ev_valid && $stable(
      {ev_code, ev_addr}
  ))
  else $error("command processor event changed before it was taken");

  a_ev_single :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> !ev_held)
  else $error("command processor found an event while it still held one");

  a_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_end |-> sb_empty && fetch_idle && !fetch_error && !halted && (bank_busy == 2'b00))
  else $error("job ended with steps or fetches outstanding");

  a_halted_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    halted && !offered |-> !ld_valid && !st_valid && !sx_valid && !ln_valid)
  else $error("step dispatched after a job-final event");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> (bank_busy == 2'b00) && !pf_req_valid && !ld_valid && !st_valid && !wt_valid && !tc_valid && !rc_valid
             && !sx_valid && !ln_valid && !ev_valid
             && (pf_outstanding == 7'd0))
  else $error("idle while a request is pending");

endmodule

bind smn_cmdproc smn_cmdproc_chk #(
    .NUM_PE  (NUM_PE),
    .PE_MULTS(PE_MULTS)
) u_cmdproc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .idle          (idle),
    .job_end       (job_end),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_code       (ev_code),
    .ev_addr       (ev_addr),
    .err_valid     (err_valid),
    .ev_held       (ev_held_reg),
    .offered       (offered_reg),
    .pf_req_valid  (pf_req_valid),
    .pf_req_ready  (pf_req_ready),
    .pf_req_addr   (pf_req_addr),
    .pf_req_beats  (pf_req_beats),
    .pf_rsp_valid  (pf_rsp_valid),
    .pf_outstanding(u_fetch.outstanding_reg),
    .ld_valid      (ld_valid),
    .ld_ready      (ld_ready),
    .ld_mem_addr   (ld_mem_addr),
    .ld_spad_addr  (ld_spad_addr),
    .ld_rows       (ld_rows),
    .st_valid      (st_valid),
    .st_ready      (st_ready),
    .st_mem_addr   (st_mem_addr),
    .st_spad_addr  (st_spad_addr),
    .st_rows       (st_rows),
    .wt_valid      (wt_valid),
    .wt_ready      (wt_ready),
    .wt_mem_addr   (wt_mem_addr),
    .wt_spad_addr  (wt_spad_addr),
    .wt_blocks     (wt_blocks),
    .wt_first_block(wt_first_block),
    .wt_block_ok   (wt_block_ok),
    .tc_valid      (tc_valid),
    .tc_ready      (tc_ready),
    .tc_bank       (tc_bank),
    .tc_first      (tc_first),
    .tc_last       (tc_last),
    .tc_w_addr     (tc_w_addr),
    .tc_x_addr     (tc_x_addr),
    .tc_rows       (tc_rows),
    .tc_rows_valid (tc_rows_valid),
    .rc_valid      (rc_valid),
    .rc_ready      (rc_ready),
    .rc_bank       (rc_bank),
    .rc_dst_addr   (rc_dst_addr),
    .rc_rows_valid (rc_rows_valid),
    .rc_cols_valid (rc_cols_valid),
    .tc_mode       (tc_mode),
    .tc_k_valid    (tc_k_valid),
    .tc_n_valid    (tc_n_valid),
    .tc_bias_en    (tc_bias_en),
    .tc_bias_low   (tc_bias_addr[2:0]),
    .tc_x_pitch_low(tc_x_pitch[1:0]),
    .sx_valid      (sx_valid),
    .sx_ready      (sx_ready),
    .sx_src_addr   (sx_src_addr),
    .sx_dst_addr   (sx_dst_addr),
    .sx_rows       (sx_rows),
    .ln_valid      (ln_valid),
    .ln_ready      (ln_ready),
    .ln_src_addr   (ln_src_addr),
    .ln_dst_addr   (ln_dst_addr),
    .ln_rows       (ln_rows),
    .run           (run_reg),
    .halted        (halted_reg),
    .fetch_idle    (fetch_idle),
    .fetch_error   (fetch_error),
    .sb_empty      (sb_empty),
    .sb_valid      (u_scoreboard.valid_reg),
    .sb_retiring   (u_scoreboard.retiring),
    .half_empty    (half_empty),
    .half_ready    (half_ready),
    .bank_busy     (bank_busy)
);
