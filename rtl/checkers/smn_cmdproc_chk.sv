`include "smn_defs.vh"

module smn_cmdproc_chk #(
    parameter NUM_PE   = 32,
    parameter PE_MULTS = 32
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         abort,
    input wire                         idle,
    input wire                         job_end,
    input wire                         ev_valid,
    input wire                         ev_ready,
    input wire [      `SMN_CODE_W-1:0] ev_code,
    input wire [      `SMN_AXI_AW-1:0] ev_addr,
    input wire                         err_valid,
    input wire                         ev_held,
    input wire [                  3:0] offered,
    input wire                         pf_req_valid,
    input wire                         pf_req_ready,
    input wire [      `SMN_AXI_AW-1:0] pf_req_addr,
    input wire [                  3:0] pf_req_beats,
    input wire                         pf_rsp_valid,
    input wire [                  6:0] pf_outstanding,
    input wire                         ld_valid,
    input wire                         ld_ready,
    input wire [      `SMN_AXI_AW-1:0] ld_mem_addr,
    input wire [     `SMN_SPAD_AW-1:0] ld_spad_addr,
    input wire [      `SMN_ROWS_W-1:0] ld_rows,
    input wire                         st_valid,
    input wire                         st_ready,
    input wire [      `SMN_AXI_AW-1:0] st_mem_addr,
    input wire [     `SMN_SPAD_AW-1:0] st_spad_addr,
    input wire [      `SMN_ROWS_W-1:0] st_rows,
    input wire                         wt_valid,
    input wire                         wt_ready,
    input wire [      `SMN_AXI_AW-1:0] wt_mem_addr,
    input wire [     `SMN_SPAD_AW-1:0] wt_spad_addr,
    input wire [`SMN_SUB_BLOCKS_W-1:0] wt_blocks,
    input wire [                 15:0] wt_first_block,
    input wire                         wt_block_ok,
    input wire                         tc_valid,
    input wire                         tc_ready,
    input wire                         tc_bank,
    input wire                         tc_first,
    input wire                         tc_last,
    input wire [     `SMN_SPAD_AW-1:0] tc_w_addr,
    input wire [     `SMN_SPAD_AW-1:0] tc_x_addr,
    input wire [    `SMN_PSUM_ROW_W:0] tc_rows,
    input wire [    `SMN_PSUM_ROW_W:0] tc_rows_valid,
    input wire                         rc_valid,
    input wire                         rc_ready,
    input wire                         rc_bank,
    input wire [     `SMN_SPAD_AW-1:0] rc_dst_addr,
    input wire [    `SMN_PSUM_ROW_W:0] rc_rows_valid,
    input wire [`SMN_LANE_COUNT_W-1:0] rc_cols_valid,
    input wire [      `SMN_MODE_W-1:0] tc_mode,
    input wire [`SMN_LANE_COUNT_W-1:0] tc_k_valid,
    input wire [`SMN_LANE_COUNT_W-1:0] tc_n_valid,
    input wire                         tc_bias_en,
    input wire [                  2:0] tc_bias_low,
    input wire [                  1:0] tc_x_pitch_low,
    input wire                         sx_valid,
    input wire                         sx_ready,
    input wire [     `SMN_SPAD_AW-1:0] sx_src_addr,
    input wire [     `SMN_SPAD_AW-1:0] sx_dst_addr,
    input wire [       `SMN_SEQ_W-1:0] sx_rows,
    input wire                         ln_valid,
    input wire                         ln_ready,
    input wire [     `SMN_SPAD_AW-1:0] ln_src_addr,
    input wire [     `SMN_SPAD_AW-1:0] ln_dst_addr,
    input wire [       `SMN_SEQ_W-1:0] ln_rows,
    input wire                         run,
    input wire                         halted,
    input wire                         fetch_idle,
    input wire                         fetch_error,
    input wire                         sb_empty,
    input wire [                  7:0] sb_valid,
    input wire [                  7:0] sb_retiring,
    input wire [                  1:0] half_empty,
    input wire [                  1:0] half_ready,
    input wire                         pass_flush,
    input wire                         pass_start,
    input wire                         start_bank,
    input wire                         pass_end,
    input wire                         enter,
    input wire [                  2:0] enter_slot,
    input wire [                  2:0] enter_port,
    input wire                         rd0_en,
    input wire [ `SMN_SPAD_LINE_W-1:0] rd0_lo,
    input wire [ `SMN_SPAD_LINE_W-1:0] rd0_hi,
    input wire                         rd1_en,
    input wire [ `SMN_SPAD_LINE_W-1:0] rd1_lo,
    input wire [ `SMN_SPAD_LINE_W-1:0] rd1_hi,
    input wire                         wr_en,
    input wire [ `SMN_SPAD_LINE_W-1:0] wr_lo,
    input wire [ `SMN_SPAD_LINE_W-1:0] wr_hi,
    input wire                         mem_en,
    input wire                         mem_write,
    input wire [  `SMN_MEM_LINE_W-1:0] mem_lo,
    input wire [  `SMN_MEM_LINE_W-1:0] mem_hi,
    input wire [                  5:0] port_start,
    input wire [                 17:0] head_slot,
    input wire                         ld_done,
    input wire                         st_read_done,
    input wire                         st_done,
    input wire                         tile_done,
    input wire                         sx_done,
    input wire                         ln_done,
    input wire                         mul_phase,
    input wire [                  2:0] mul_slot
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

  // accumulator banks with passes started and not yet drained
  localparam PASS_DEPTH = 4;

  logic       pass_bank [PASS_DEPTH];
  logic [1:0] pass_wr;
  logic [1:0] pass_rd;
  logic [1:0] bank_count[         2];

  always_ff @(posedge clk) begin
    if (!rst_n || pass_flush) begin
      pass_wr <= '0;
      pass_rd <= '0;
      for (int b = 0; b < 2; b++) bank_count[b] <= '0;
    end else begin
      if (pass_start) begin
        pass_bank[pass_wr] <= start_bank;
        pass_wr <= pass_wr + 2'd1;
      end
      if (pass_end) pass_rd <= pass_rd + 2'd1;
      for (int b = 0; b < 2; b++) begin
        bank_count[b] <= bank_count[b] + 2'((pass_start && start_bank == b[0]) ? 1 : 0)
                       - 2'((pass_end && pass_bank[pass_rd] == b[0]) ? 1 : 0);
      end
    end
  end

  wire [1:0] bank_busy = {bank_count[1] != 2'd0, bank_count[0] != 2'd0};

  a_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_end |-> sb_empty && fetch_idle && !fetch_error && !halted && (bank_busy == 2'b00))
  else $error("job ended with steps or fetches outstanding");

  a_halted_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    halted |-> (!ld_valid || offered[0]) && (!st_valid || offered[1]) && (!sx_valid || offered[2])
               && (!ln_valid || offered[3]) && !port_start[2] && !port_start[5])
  else $error("step dispatched after a job-final event");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> (bank_busy == 2'b00) && !pf_req_valid && !ld_valid && !st_valid && !wt_valid && !tc_valid && !rc_valid
             && !sx_valid && !ln_valid && !ev_valid
             && (pf_outstanding == 7'd0))
  else $error("idle while a request is pending");


  // window order, tracked apart from the scoreboard: every entry records the
  // entries that were in the window when it entered, and a start must find
  // none of them still holding a range that conflicts with its own
  localparam ENTRIES = 8;
  localparam PORTS = 6;
  localparam [2:0] PORT_FENCE = 3'd5;

  logic [         ENTRIES-1:0] live;
  logic [         ENTRIES-1:0] held;
  logic [         ENTRIES-1:0] started;
  logic [         ENTRIES-1:0] older       [ENTRIES];
  logic [                 2:0] port_of     [ENTRIES];
  logic [         ENTRIES-1:0] e_rd0_en;
  logic [         ENTRIES-1:0] e_rd1_en;
  logic [         ENTRIES-1:0] e_wr_en;
  logic [         ENTRIES-1:0] e_mem_en;
  logic [         ENTRIES-1:0] e_mem_write;
  logic [`SMN_SPAD_LINE_W-1:0] e_rd0_lo    [ENTRIES];
  logic [`SMN_SPAD_LINE_W-1:0] e_rd0_hi    [ENTRIES];
  logic [`SMN_SPAD_LINE_W-1:0] e_rd1_lo    [ENTRIES];
  logic [`SMN_SPAD_LINE_W-1:0] e_rd1_hi    [ENTRIES];
  logic [`SMN_SPAD_LINE_W-1:0] e_wr_lo     [ENTRIES];
  logic [`SMN_SPAD_LINE_W-1:0] e_wr_hi     [ENTRIES];
  logic [ `SMN_MEM_LINE_W-1:0] e_mem_lo    [ENTRIES];
  logic [ `SMN_MEM_LINE_W-1:0] e_mem_hi    [ENTRIES];

  // started steps of each port in start order, popped by that port's done
  logic [                 2:0] flight      [  PORTS] [ENTRIES];
  logic [                 3:0] flight_wr   [  PORTS];
  logic [                 3:0] flight_rd   [  PORTS];
  logic [                 3:0] read_rd;

  function automatic logic overlap16(
      logic [`SMN_SPAD_LINE_W-1:0] a_lo, logic [`SMN_SPAD_LINE_W-1:0] a_hi,
      logic [`SMN_SPAD_LINE_W-1:0] b_lo, logic [`SMN_SPAD_LINE_W-1:0] b_hi);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  function automatic logic overlap36(
      logic [`SMN_MEM_LINE_W-1:0] a_lo, logic [`SMN_MEM_LINE_W-1:0] a_hi,
      logic [`SMN_MEM_LINE_W-1:0] b_lo, logic [`SMN_MEM_LINE_W-1:0] b_hi);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  // older entry o against newer entry n
  function automatic logic range_conflict(logic [2:0] o, logic [2:0] n);
    logic raw, war, waw;
    raw = e_wr_en[o] &&
        ((e_rd0_en[n] && overlap16(e_rd0_lo[n], e_rd0_hi[n], e_wr_lo[o], e_wr_hi[o])) ||
         (e_rd1_en[n] && overlap16(e_rd1_lo[n], e_rd1_hi[n], e_wr_lo[o], e_wr_hi[o])));
    war = e_wr_en[n] &&
        ((e_rd0_en[o] && overlap16(e_wr_lo[n], e_wr_hi[n], e_rd0_lo[o], e_rd0_hi[o])) ||
         (e_rd1_en[o] && overlap16(e_wr_lo[n], e_wr_hi[n], e_rd1_lo[o], e_rd1_hi[o])));
    waw = e_wr_en[n] && e_wr_en[o] && overlap16(e_wr_lo[n], e_wr_hi[n], e_wr_lo[o], e_wr_hi[o]);
    return raw || war || waw;
  endfunction

  function automatic logic memory_conflict(logic [2:0] o, logic [2:0] n);
    return e_mem_en[o] && e_mem_en[n] && (e_mem_write[o] || e_mem_write[n]) &&
        overlap36(e_mem_lo[n], e_mem_hi[n], e_mem_lo[o], e_mem_hi[o]);
  endfunction

  wire  [  PORTS-1:0] port_done = {1'b0, ln_done, sx_done, tile_done, st_done, ld_done};

  logic [ENTRIES-1:0] finishing;
  logic [ENTRIES-1:0] reading;
  always_comb begin
    finishing = '0;
    reading   = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_done[p]) finishing[flight[p][flight_rd[p][2:0]]] = 1'b1;
    end
    if (port_start[PORT_FENCE]) finishing[head_slot[3*PORT_FENCE+:3]] = 1'b1;
    if (st_read_done) reading[flight[1][read_rd[2:0]]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      live    <= '0;
      held    <= '0;
      started <= '0;
      read_rd <= '0;
      for (int p = 0; p < PORTS; p++) begin
        flight_wr[p] <= '0;
        flight_rd[p] <= '0;
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (port_start[p]) begin
          flight[p][flight_wr[p][2:0]] <= head_slot[3*p+:3];
          flight_wr[p] <= flight_wr[p] + 4'd1;
        end
        if (port_done[p]) flight_rd[p] <= flight_rd[p] + 4'd1;
      end
      if (st_read_done) read_rd <= read_rd + 4'd1;
      for (int p = 0; p < PORTS; p++) begin
        if (port_start[p]) started[head_slot[3*p+:3]] <= 1'b1;
      end
      live <= live & ~finishing;
      held <= held & ~finishing & ~reading;
      if (enter) begin
        live[enter_slot]    <= 1'b1;
        held[enter_slot]    <= 1'b1;
        started[enter_slot] <= 1'b0;
        for (int e = 0; e < ENTRIES; e++) older[e][enter_slot] <= 1'b0;
        older[enter_slot]       <= live;
        port_of[enter_slot]     <= enter_port;
        e_rd0_en[enter_slot]    <= rd0_en;
        e_rd1_en[enter_slot]    <= rd1_en;
        e_wr_en[enter_slot]     <= wr_en;
        e_mem_en[enter_slot]    <= mem_en;
        e_mem_write[enter_slot] <= mem_write;
        e_rd0_lo[enter_slot]    <= rd0_lo;
        e_rd0_hi[enter_slot]    <= rd0_hi;
        e_rd1_lo[enter_slot]    <= rd1_lo;
        e_rd1_hi[enter_slot]    <= rd1_hi;
        e_wr_lo[enter_slot]     <= wr_lo;
        e_wr_hi[enter_slot]     <= wr_hi;
        e_mem_lo[enter_slot]    <= mem_lo;
        e_mem_hi[enter_slot]    <= mem_hi;
      end
    end
  end

  // a start that an older step should have held back, or that passes an
  // older step of its own port
  logic start_conflict;
  logic start_out_of_order;
  logic start_unknown;
  always_comb begin
    start_conflict = 1'b0;
    start_out_of_order = 1'b0;
    start_unknown = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_start[p]) begin
        automatic logic [2:0] n = head_slot[3*p+:3];
        if (!live[n] || started[n] || port_of[n] != p[2:0]) start_unknown = 1'b1;
        for (int o = 0; o < ENTRIES; o++) begin
          if (older[n][o] && live[o]) begin
            if (p == int'(PORT_FENCE) || port_of[o] == PORT_FENCE || memory_conflict(
                    3'(o), n
                ) || (held[o] && range_conflict(
                    3'(o), n
                ))) begin
              start_conflict = 1'b1;
            end
            if (port_of[o] == p[2:0] && !started[o]) start_out_of_order = 1'b1;
          end
        end
      end
    end
  end

  a_start_conflict :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !start_conflict)
  else $error("step started while an older step in the window conflicts with it");

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !start_out_of_order)
  else $error("step started ahead of an older step of its own port");

  a_start_entry :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !start_unknown)
  else $error("step started that is not waiting in the window");

  // the range check multiplies six operand pairs, and the two padding slots
  // must never be read
  a_mul_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) mul_phase |-> mul_slot < 3'd6)
  else $error("range check read an operand slot past its six pairs");

  a_window_live :
  assert property (@(posedge clk) disable iff (!rst_n || abort) live == sb_valid)
  else $error("scoreboard window differs from the steps entered and not completed");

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
    .offered       (u_dispatch.offered_reg),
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
    .sb_empty      (u_dispatch.sb_empty),
    .sb_valid      (u_dispatch.u_scoreboard.valid_reg),
    .sb_retiring   (u_dispatch.u_scoreboard.retiring),
    .half_empty    (u_dispatch.half_empty),
    .half_ready    (half_ready),
    .pass_flush    (flush),
    .pass_start    (u_tile_seq.pass_push),
    .start_bank    (u_tile_seq.bank_reg),
    .pass_end      (u_tile_seq.pass_pop),
    .enter         (u_dispatch.enter),
    .enter_slot    (u_dispatch.enter_slot),
    .enter_port    (u_dispatch.step_port),
    .rd0_en        (u_dispatch.step_rd0_en),
    .rd0_lo        (u_dispatch.step_rd0_lo),
    .rd0_hi        (u_dispatch.step_rd0_hi),
    .rd1_en        (u_dispatch.step_rd1_en),
    .rd1_lo        (u_dispatch.step_rd1_lo),
    .rd1_hi        (u_dispatch.step_rd1_hi),
    .wr_en         (u_dispatch.step_wr_en),
    .wr_lo         (u_dispatch.step_wr_lo),
    .wr_hi         (u_dispatch.step_wr_hi),
    .mem_en        (u_dispatch.step_mem_en),
    .mem_write     (u_dispatch.step_mem_write),
    .mem_lo        ({1'b0, u_dispatch.step_mem_lo}),
    .mem_hi        (u_dispatch.step_mem_hi),
    .port_start    (u_dispatch.port_start),
    .head_slot     (u_dispatch.head_slot),
    .ld_done       (u_dispatch.u_scoreboard.ld_done),
    .st_read_done  (u_dispatch.u_scoreboard.st_read_done),
    .st_done       (u_dispatch.u_scoreboard.st_done),
    .tile_done     (u_dispatch.u_scoreboard.tile_done),
    .sx_done       (u_dispatch.u_scoreboard.sx_done),
    .ln_done       (u_dispatch.u_scoreboard.ln_done),
    .mul_phase     (u_dispatch.u_decode.u_check.u_range.mul_phase),
    .mul_slot      (u_dispatch.u_decode.u_check.u_range.mul_slot)
);
