`include "smn_defs.vh"

module smn_dma_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    engine_rst_n,
    input wire                    abort,
    input wire                    write_gate_open,
    input wire [`SMN_AXI_IDW-1:0] m_axi_awid,
    input wire [ `SMN_AXI_AW-1:0] m_axi_awaddr,
    input wire [             7:0] m_axi_awlen,
    input wire [             2:0] m_axi_awsize,
    input wire [             1:0] m_axi_awburst,
    input wire                    m_axi_awvalid,
    input wire                    m_axi_awready,
    input wire [ `SMN_AXI_DW-1:0] m_axi_wdata,
    input wire                    m_axi_wlast,
    input wire                    m_axi_wvalid,
    input wire                    m_axi_wready,
    input wire                    m_axi_bvalid,
    input wire                    m_axi_bready,
    input wire [`SMN_AXI_IDW-1:0] m_axi_arid,
    input wire [ `SMN_AXI_AW-1:0] m_axi_araddr,
    input wire [             7:0] m_axi_arlen,
    input wire [             2:0] m_axi_arsize,
    input wire [             1:0] m_axi_arburst,
    input wire                    m_axi_arvalid,
    input wire                    m_axi_arready,
    input wire                    m_axi_rlast,
    input wire                    m_axi_rvalid,
    input wire                    m_axi_rready,
    // only the alignment and size bits of the command fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                    dq_req_valid,
    input wire                    dq_req_ready,
    input wire [ `SMN_AXI_AW-1:0] dq_req_addr,
    input wire [             3:0] dq_req_beats,
    input wire                    pf_req_valid,
    input wire                    pf_req_ready,
    input wire [ `SMN_AXI_AW-1:0] pf_req_addr,
    input wire [             3:0] pf_req_beats,
    input wire                    ld_valid,
    input wire                    ld_ready,
    input wire [ `SMN_AXI_AW-1:0] ld_mem_addr,
    input wire [`SMN_SPAD_AW-1:0] ld_spad_addr,
    input wire [            15:0] ld_row_bytes,
    input wire [            15:0] ld_rows,
    input wire [            31:0] ld_mem_stride,
    input wire [`SMN_SPAD_AW-1:0] ld_spad_stride,
    input wire                    st_valid,
    input wire                    st_ready,
    input wire [ `SMN_AXI_AW-1:0] st_mem_addr,
    input wire [`SMN_SPAD_AW-1:0] st_spad_addr,
    input wire [            15:0] st_row_bytes,
    input wire [            15:0] st_rows,
    input wire [            31:0] st_mem_stride,
    input wire [`SMN_SPAD_AW-1:0] st_spad_stride,
    input wire                    wt_valid,
    input wire                    wt_ready,
    input wire [ `SMN_AXI_AW-1:0] wt_mem_addr,
    input wire [`SMN_SPAD_AW-1:0] wt_spad_addr,
    input wire [  `SMN_DIM_W+4:0] wt_payload_bytes,
    input wire [             7:0] wt_blocks,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    spw_req_valid,
    input wire                    spw_req_ready,
    input wire                    spw_wack,
    // only the parameter-store bit and the upper data bytes are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SMN_SPAD_AW-1:0] spw_req_addr,
    input wire [ `SMN_AXI_DW-1:0] spw_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    spr_req_valid,
    input wire                    spr_req_ready,
    input wire [`SMN_SPAD_AW-1:0] spr_req_addr,
    input wire                    spr_rsp_valid,
    input wire [             2:0] rd_orphans,
    input wire [             1:0] wr_orphans,
    input wire                    wr_fence,
    input wire [             5:0] rd_outstanding,
    input wire [             5:0] wr_outstanding,
    input wire                    idle,
    input wire                    ld_done,
    input wire                    st_done,
    input wire                    st_read_done,
    input wire                    rd_ld_done,
    input wire                    wr_st_done,
    input wire [             4:0] slot_pending,
    input wire                    ev_valid,
    input wire                    ev_ready,
    input wire [ `SMN_CODE_W-1:0] ev_code,
    input wire [ `SMN_CODE_W-1:0] pick_code,
    input wire [             4:0] slot_ack,
    input wire [ `SMN_AXI_AW-1:0] ev_addr,
    input wire [             5:0] ld_open_reg,
    input wire [             5:0] st_open_reg,
    input wire [             5:0] ld_held_reg,
    input wire [             5:0] st_held_reg
);

  localparam MAX_OUT = `SMN_MAX_OUTSTANDING;
  localparam LEN_DEPTH = 64;

  wire       ar_hs = m_axi_arvalid && m_axi_arready;
  wire       aw_hs = m_axi_awvalid && m_axi_awready;
  wire       w_hs = m_axi_wvalid && m_axi_wready;
  wire       r_last_hs = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire       b_hs = m_axi_bvalid && m_axi_bready;

  reg        ar_held_reg;
  reg        aw_held_reg;
  reg  [6:0] reads_reg;
  reg  [6:0] writes_reg;
  reg  [7:0] len_mem                                                 [0:LEN_DEPTH-1];
  reg  [6:0] len_head_reg;
  reg  [6:0] len_tail_reg;
  reg  [7:0] w_beat_reg;
  reg  [2:0] rd_orphans_reg;
  reg  [1:0] wr_orphans_reg;
  reg  [6:0] st_read_ahead_reg;
  reg  [4:0] wack_owed_reg;
  reg  [6:0] reads_owed_reg;

  wire       ar_new = m_axi_arvalid && !ar_held_reg;
  wire       aw_new = m_axi_awvalid && !aw_held_reg;

  always @(posedge clk) begin
    if (!rst_n || !engine_rst_n) begin
      wack_owed_reg <= 5'd0;
    end else begin
      wack_owed_reg <= wack_owed_reg + {4'd0, spw_req_valid && spw_req_ready} - {4'd0, spw_wack};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !engine_rst_n) begin
      reads_owed_reg <= 7'd0;
    end else begin
      reads_owed_reg <= reads_owed_reg + {6'd0, spr_req_valid && spr_req_ready} -
          {6'd0, spr_rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st_read_ahead_reg <= 7'd0;
      ar_held_reg <= 1'b0;
      aw_held_reg <= 1'b0;
      reads_reg <= 7'd0;
      writes_reg <= 7'd0;
      len_head_reg <= 7'd0;
      len_tail_reg <= 7'd0;
      w_beat_reg <= 8'd0;
      rd_orphans_reg <= 3'd0;
      wr_orphans_reg <= 2'd0;
    end else begin
      if (!engine_rst_n || abort) begin
        st_read_ahead_reg <= 7'd0;
      end else begin
        st_read_ahead_reg <= st_read_ahead_reg + {6'd0, st_read_done} - {6'd0, wr_st_done};
      end
      rd_orphans_reg <= rd_orphans;
      wr_orphans_reg <= wr_orphans;
      ar_held_reg <= m_axi_arvalid && !m_axi_arready;
      aw_held_reg <= m_axi_awvalid && !m_axi_awready;
      reads_reg <= reads_reg + {6'd0, ar_hs} - {6'd0, r_last_hs};
      writes_reg <= writes_reg + {6'd0, aw_hs} - {6'd0, b_hs};
      if (aw_hs) begin
        len_mem[len_tail_reg[5:0]] <= m_axi_awlen;
        len_tail_reg <= len_tail_reg + 7'd1;
      end
      if (w_hs) begin
        w_beat_reg <= m_axi_wlast ? 8'd0 : w_beat_reg + 8'd1;
        if (m_axi_wlast) begin
          len_head_reg <= len_head_reg + 7'd1;
        end
      end
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  // handshakes
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  a_spr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !engine_rst_n || abort)
      spr_req_valid && !spr_req_ready |=> spr_req_valid && $stable(
      spr_req_addr
  ));

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      m_axi_araddr[4:0] == 5'd0 && ({1'b0, m_axi_araddr[11:0]} + {3'd0, m_axi_arlen[3:0] + 5'd1, 5'd0}) <= 13'd4096);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[4:0] == 5'd0 && ({1'b0, m_axi_awaddr[11:0]} + {3'd0, m_axi_awlen[3:0] + 5'd1, 5'd0}) <= 13'd4096);
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == `SMN_ID_FETCH || m_axi_arid == `SMN_ID_ACT_LOAD ||
      m_axi_arid == `SMN_ID_WEIGHT);
  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == `SMN_ID_ACT_STORE || m_axi_awid == `SMN_ID_RECORD);

  // outstanding limits, counted at the bus and inside
  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_reg <= MAX_OUT);
  a_writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_reg <= MAX_OUT);
  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= MAX_OUT);
  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= MAX_OUT);

  // write data in address order
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> len_head_reg != len_tail_reg);
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_hs && len_head_reg != len_tail_reg |->
      m_axi_wlast == (w_beat_reg == len_mem[len_head_reg[5:0]]));

  // gate, orphans and the write data fence
  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new && m_axi_awid == `SMN_ID_ACT_STORE |-> $past(
      rst_n
  ) && ($past(
      write_gate_open
  )));
  a_ar_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> !rd_orphans_reg[m_axi_arid[1:0]]);
  a_aw_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_new |-> !wr_orphans_reg[m_axi_awid == `SMN_ID_RECORD]);
  a_aw_fence :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> $past(
      rst_n
  ) && (!$past(
      wr_fence
  )));
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> $past(
      rst_n
  ) && (!$past(
      abort
  ) || m_axi_arid == `SMN_ID_FETCH));

  // command fields the unit relies on
  a_fetch_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_req_valid && dq_req_ready |-> dq_req_beats != 4'd0 && dq_req_beats <= 4'd8 &&
      dq_req_addr[4:0] == 5'd0 && ({1'b0, dq_req_addr[11:0]} + {4'd0, dq_req_beats, 5'd0}) <= 13'd4096);
  a_program_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_req_valid && pf_req_ready |-> pf_req_beats != 4'd0 && pf_req_beats <= 4'd8 &&
      pf_req_addr[4:0] == 5'd0 && ({1'b0, pf_req_addr[11:0]} + {4'd0, pf_req_beats, 5'd0}) <= 13'd4096);
  a_load_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_valid && ld_ready |-> ld_mem_addr[4:0] == 5'd0 && ld_spad_addr[4:0] == 5'd0 &&
      ld_row_bytes[4:0] == 5'd0 && ld_row_bytes != 16'd0 && ld_rows != 16'd0 &&
      ld_mem_stride[4:0] == 5'd0 && ld_spad_stride[4:0] == 5'd0);
  a_store_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_valid && st_ready |-> st_mem_addr[4:0] == 5'd0 && st_spad_addr[4:0] == 5'd0 &&
      !st_spad_addr[`SMN_SPAD_PARAM_BIT] && st_row_bytes[4:0] == 5'd0 && st_row_bytes != 16'd0 &&
      st_rows != 16'd0 && st_mem_stride[4:0] == 5'd0 && st_spad_stride[4:0] == 5'd0);
  a_weight_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_valid && wt_ready |-> wt_mem_addr[4:0] == 5'd0 && wt_spad_addr[4:0] == 5'd0 &&
      wt_payload_bytes[4:0] == 5'd0 && wt_payload_bytes != 0 && wt_blocks != 8'd0);

  // at most ten accepted writes wait, eight granted and two in the port's
  // buffer, and each is acknowledged once
  a_wack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !engine_rst_n)
      wack_owed_reg <= 5'd10 && !(spw_wack && wack_owed_reg == 5'd0));

  // every store read has a slot of the write buffer, and the unit is idle only
  // once every read has returned and every write has been acknowledged
  a_reads_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !engine_rst_n)
      reads_owed_reg <= 7'd64 && !(spr_rsp_valid && reads_owed_reg == 7'd0));
  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !engine_rst_n)
      idle |-> reads_owed_reg == 7'd0 && wack_owed_reg == 5'd0);

  // stores never read the parameter store
  a_store_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      spr_req_valid |-> !spr_req_addr[`SMN_SPAD_PARAM_BIT]);

  // parameter-store writes carry one word
  a_param_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      spw_req_valid && spw_req_addr[`SMN_SPAD_PARAM_BIT] |->
      spw_req_wdata[`SMN_AXI_DW-1:64] == {(`SMN_AXI_DW - 64) {1'b0}});

  // idle means nothing is left on the bus but orphans
  a_idle_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle && rd_orphans == 3'd0 |-> reads_reg == 7'd0);
  a_idle_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle && wr_orphans == 2'd0 |-> writes_reg == 7'd0);

  // completions leave only after every pending event has been posted
  a_done_after_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_done || st_done |-> slot_pending == 5'd0 && !ev_valid && !abort);
  a_ld_held_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ld_done |-> ld_held_reg != 6'h3f);
  a_st_held_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_st_done |-> st_held_reg != 6'h3f);
  a_ld_held_open :
  assert property (@(posedge clk) disable iff (!rst_n) ld_held_reg <= ld_open_reg);
  a_st_held_open :
  assert property (@(posedge clk) disable iff (!rst_n) st_held_reg <= st_open_reg);
  a_ld_open_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid && ld_ready |-> ld_open_reg != 6'h3f);
  a_st_open_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) st_valid && st_ready |-> st_open_reg != 6'h3f);

  // a store's scratchpad is released before its write responses are in
  a_st_read_first :
  assert property (@(posedge clk) disable iff (!rst_n || !engine_rst_n || abort)
      wr_st_done |-> st_read_ahead_reg != 7'd0);

  // an event is held until it is taken, and idle waits for it
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_code
  ) && $stable(
      ev_addr
  ));
  a_ev_code_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_ack != 5'd0 |-> (pick_code >= `SMN_EV_CRC_MISMATCH && pick_code <= `SMN_EV_WR_DECERR) ||
      pick_code == `SMN_EV_AXI_TIMEOUT);
  a_idle_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !ev_valid && slot_pending == 5'd0);

endmodule

bind smn_dma smn_dma_chk u_dma_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .engine_rst_n    (engine_rst_n),
    .abort           (abort),
    .write_gate_open (write_gate_open),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_rlast     (m_axi_rlast),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .dq_req_valid    (dq_req_valid),
    .dq_req_ready    (dq_req_ready),
    .dq_req_addr     (dq_req_addr),
    .dq_req_beats    (dq_req_beats),
    .pf_req_valid    (pf_req_valid),
    .pf_req_ready    (pf_req_ready),
    .pf_req_addr     (pf_req_addr),
    .pf_req_beats    (pf_req_beats),
    .ld_valid        (ld_valid),
    .ld_ready        (ld_ready),
    .ld_mem_addr     (ld_mem_addr),
    .ld_spad_addr    (ld_spad_addr),
    .ld_row_bytes    (ld_row_bytes),
    .ld_rows         (ld_rows),
    .ld_mem_stride   (ld_mem_stride),
    .ld_spad_stride  (ld_spad_stride),
    .st_valid        (st_valid),
    .st_ready        (st_ready),
    .st_mem_addr     (st_mem_addr),
    .st_spad_addr    (st_spad_addr),
    .st_row_bytes    (st_row_bytes),
    .st_rows         (st_rows),
    .st_mem_stride   (st_mem_stride),
    .st_spad_stride  (st_spad_stride),
    .wt_valid        (wt_valid),
    .wt_ready        (wt_ready),
    .wt_mem_addr     (wt_mem_addr),
    .wt_spad_addr    (wt_spad_addr),
    .wt_payload_bytes(wt_payload_bytes),
    .wt_blocks       (wt_blocks),
    .spw_req_valid   (spw_req_valid),
    .spw_req_ready   (spw_req_ready),
    .spw_wack        (spw_wack),
    .spw_req_addr    (spw_req_addr),
    .spw_req_wdata   (spw_req_wdata),
    .spr_req_valid   (spr_req_valid),
    .spr_req_ready   (spr_req_ready),
    .spr_req_addr    (spr_req_addr),
    .spr_rsp_valid   (spr_rsp_valid),
    .rd_orphans      (rd_orphans),
    .wr_orphans      (wr_orphans),
    .wr_fence        (wr_fence),
    .rd_outstanding  (rd_outstanding),
    .wr_outstanding  (wr_outstanding),
    .idle            (idle),
    .ld_done         (ld_done),
    .st_done         (st_done),
    .st_read_done    (st_read_done),
    .rd_ld_done      (rd_ld_done),
    .wr_st_done      (wr_st_done),
    .slot_pending    (slot_pending),
    .ev_valid        (ev_valid),
    .ev_ready        (ev_ready),
    .ev_code         (ev_code),
    .pick_code       (pick_code),
    .slot_ack        (slot_ack),
    .ev_addr         (ev_addr),
    .ld_open_reg     (ld_open_reg),
    .st_open_reg     (st_open_reg),
    .ld_held_reg     (ld_held_reg),
    .st_held_reg     (st_held_reg)
);
