`include "smn_defs.vh"

module smn_cover #(
    parameter NUM_EV     = 5,
    parameter SPAD_DEPTH = 2048
) (
    input wire clk,
    input wire rst_n,

    // host and memory ports
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire s_axil_bvalid,
    input wire s_axil_bready,

    // scratchpad ports
    input wire                       str_req_valid,
    input wire                       str_req_ready,
    input wire [               14:0] str_req_place,
    input wire                       tld_req_valid,
    input wire                       tld_req_ready,
    input wire [               14:0] tld_req_place,
    input wire                       tld_req_wide,
    input wire                       rqr_req_valid,
    input wire                       rqr_req_ready,
    input wire [               14:0] rqr_req_place,
    input wire                       rqw_req_valid,
    input wire                       rqw_req_ready,
    input wire [               14:0] rqw_req_place,
    input wire [2*`SMN_AXI_DW/8-1:0] rqw_req_wstrb,
    input wire                       smx_req_valid,
    input wire                       smx_req_ready,
    input wire                       lnm_req_valid,
    input wire                       lnm_req_ready,
    input wire                       lnm_req_write,
    input wire [               14:0] lnm_req_place,
    input wire [2*`SMN_AXI_DW/8-1:0] lnm_req_wstrb,
    input wire                       dmar_req_valid,
    input wire                       dmar_req_ready,
    input wire                       dmaw_req_valid,
    input wire                       dmaw_req_ready,
    input wire                       erw_req_valid,
    input wire                       erw_req_ready,

    // queues and the step window
    input wire [5:0] dma_rd_outstanding,
    input wire [5:0] dma_wr_outstanding,
    input wire [7:0] window_valid,
    input wire [5:0] window_waiting,
    input wire [5:0] window_head_go,

    // row steps
    input wire                  sx_valid,
    input wire                  sx_ready,
    input wire [`SMN_SEQ_W-1:0] sx_rows,
    input wire                  ln_valid,
    input wire                  ln_ready,
    input wire [`SMN_SEQ_W-1:0] ln_rows,

    // events, faults and jobs
    input wire [        NUM_EV-1:0] ev_valid,
    input wire [        NUM_EV-1:0] ev_ready,
    input wire                      watchdog_taken,
    input wire [`SMN_EV_DROP_W-1:0] ev_dropped,
    input wire [               3:0] ecc_corr_inc,
    input wire                      flog_valid,
    input wire [  `SMN_CLASS_W-1:0] flog_class,
    input wire [               2:0] errmgr_state,
    input wire                      job_active,
    input wire                      job_restart,
    input wire                      retire_valid,
    input wire [ `SMN_STATUS_W-1:0] retire_status,
    input wire                      sw_abort,
    input wire                      sw_engine_reset
);

  localparam EV_CMDQ = 0;
  localparam EV_CMDPROC = 1;
  localparam EV_DMA = 2;
  localparam EV_SPAD = 3;
  localparam EV_ACCUM = 4;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam integer LAST_ROW = SPAD_DEPTH - 1;
  localparam PLACE_W = 15;

  // a window from the row's lane start runs past lane 7 into the next row,
  // which on the last row of a group is row 0 of the next group
  function automatic wraps_group(input [PLACE_W-1:0] place, input [7:0] slots);
    integer slot;
    begin
      wraps_group = 1'b0;
      if (!place[PLACE_W-1] && {21'd0, place[13:3]} == LAST_ROW) begin
        for (slot = 0; slot < 8; slot = slot + 1) begin
          if (slots[slot] && (slot + {29'd0, place[2:0]} >= 8)) wraps_group = 1'b1;
        end
      end
    end
  endfunction

  function automatic [7:0] strobed_slots(input [2*`SMN_AXI_DW/8-1:0] strobes);
    integer slot;
    begin
      for (slot = 0; slot < 8; slot = slot + 1) strobed_slots[slot] = |strobes[slot*8+:8];
    end
  endfunction

  wire str_wraps = str_req_valid && str_req_ready && wraps_group(str_req_place, 8'h0f);
  wire tld_wraps = tld_req_valid && tld_req_ready && wraps_group(
      tld_req_place, tld_req_wide ? 8'hff : 8'h0f
  );
  wire rqr_wraps = rqr_req_valid && rqr_req_ready && wraps_group(rqr_req_place, 8'h0f);
  wire rqw_wraps = rqw_req_valid && rqw_req_ready && wraps_group(
      rqw_req_place, strobed_slots(rqw_req_wstrb)
  );
  wire lnm_wraps = lnm_req_valid && lnm_req_ready && wraps_group(
      lnm_req_place, lnm_req_write ? strobed_slots(lnm_req_wstrb) : 8'hff
  );

  // memory and host back-pressure
  c_axi_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_axi_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
  c_axi_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);
  c_axil_r_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);
  c_axil_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

  // scratchpad back-pressure
  c_spad_str_stall :
  cover property (@(posedge clk) disable iff (!rst_n) str_req_valid && !str_req_ready);
  c_spad_tld_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tld_req_valid && !tld_req_ready);
  c_spad_rqr_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rqr_req_valid && !rqr_req_ready);
  c_spad_rqw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rqw_req_valid && !rqw_req_ready);
  c_spad_smx_stall :
  cover property (@(posedge clk) disable iff (!rst_n) smx_req_valid && !smx_req_ready);
  c_spad_lnm_stall :
  cover property (@(posedge clk) disable iff (!rst_n) lnm_req_valid && !lnm_req_ready);
  c_spad_dmar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) dmar_req_valid && !dmar_req_ready);
  c_spad_dmaw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) dmaw_req_valid && !dmaw_req_ready);
  // the rewrite runs alone on the scratchpad, so its buffer never fills and
  // only back-to-back words are left to see
  c_spad_erw_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      erw_req_valid && erw_req_ready && $past(rst_n && erw_req_valid && erw_req_ready));

  // full queues
  c_dma_reads_full :
  cover property (@(posedge clk) disable iff (!rst_n) dma_rd_outstanding == 6'd32);
  c_dma_writes_full :
  cover property (@(posedge clk) disable iff (!rst_n) dma_wr_outstanding == 6'd32);
  c_event_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) |(ev_valid & ~ev_ready));
  c_window_full_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      &window_valid && |(window_waiting & ~window_head_go));

  // window placement and row steps
  c_window_wraps_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      str_wraps || tld_wraps || rqr_wraps || rqw_wraps || lnm_wraps);
  c_softmax_one_row :
  cover property (@(posedge clk) disable iff (!rst_n) sx_valid && sx_ready && sx_rows == 1);
  c_layernorm_one_row :
  cover property (@(posedge clk) disable iff (!rst_n) ln_valid && ln_ready && ln_rows == 1);

  // event sources
  c_event_cmdq :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid[EV_CMDQ] && ev_ready[EV_CMDQ]);
  c_event_cmdproc :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid[EV_CMDPROC] && ev_ready[EV_CMDPROC]);
  c_event_dma :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid[EV_DMA] && ev_ready[EV_DMA]);
  c_event_spad :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid[EV_SPAD] && ev_ready[EV_SPAD]);
  c_event_accum :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid[EV_ACCUM] && ev_ready[EV_ACCUM]);
  c_event_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n) watchdog_taken);
  c_event_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) ev_dropped != '0);

  // fault classes
  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr_inc != 4'd0);
  c_class_logged :
  cover property (@(posedge clk) disable iff (!rst_n)
      flog_valid && flog_class == `SMN_CLASS_LOGGED);
  c_class_job :
  cover property (@(posedge clk) disable iff (!rst_n) flog_valid && flog_class == `SMN_CLASS_JOB);
  c_class_job_final :
  cover property (@(posedge clk) disable iff (!rst_n)
      flog_valid && flog_class == `SMN_CLASS_JOB_FINAL);
  c_class_engine :
  cover property (@(posedge clk) disable iff (!rst_n)
      flog_valid && flog_class == `SMN_CLASS_ENGINE);

  // recovery
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) job_restart);
  c_retries_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
      retire_valid && retire_status == `SMN_STATUS_FAILED);
  c_drain_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n) errmgr_state == ST_DRAIN && |ev_valid);

  // resets and aborts under a running job
  c_reset_midjob :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(job_active));
  c_engine_reset_midjob :
  cover property (@(posedge clk) disable iff (!rst_n) sw_engine_reset && job_active);
  c_abort_midjob :
  cover property (@(posedge clk) disable iff (!rst_n) sw_abort && job_active);

endmodule

bind smn_npu_top smn_cover #(
    .NUM_EV    (NUM_EV),
    .SPAD_DEPTH(SPAD_DEPTH)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .str_req_valid(str_req_valid),
    .str_req_ready(str_req_ready),
    .str_req_place({
      str_req_addr[`SMN_SPAD_PARAM_BIT], str_req_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_LANE_LSB]
    }),
    .tld_req_valid(tld_req_valid),
    .tld_req_ready(tld_req_ready),
    .tld_req_place({
      tld_req_addr[`SMN_SPAD_PARAM_BIT], tld_req_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_LANE_LSB]
    }),
    .tld_req_wide(tld_req_wide),
    .rqr_req_valid(rqr_req_valid),
    .rqr_req_ready(rqr_req_ready),
    .rqr_req_place({
      rqr_req_addr[`SMN_SPAD_PARAM_BIT], rqr_req_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_LANE_LSB]
    }),
    .rqw_req_valid(rqw_req_valid),
    .rqw_req_ready(rqw_req_ready),
    .rqw_req_place({
      rqw_req_addr[`SMN_SPAD_PARAM_BIT], rqw_req_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_LANE_LSB]
    }),
    .rqw_req_wstrb(rqw_req_wstrb),
    .smx_req_valid(smx_req_valid),
    .smx_req_ready(smx_req_ready),
    .lnm_req_valid(lnm_req_valid),
    .lnm_req_ready(lnm_req_ready),
    .lnm_req_write(lnm_req_write),
    .lnm_req_place({
      lnm_req_addr[`SMN_SPAD_PARAM_BIT], lnm_req_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_LANE_LSB]
    }),
    .lnm_req_wstrb(lnm_req_wstrb),
    .dmar_req_valid(dmar_req_valid),
    .dmar_req_ready(dmar_req_ready),
    .dmaw_req_valid(dmaw_req_valid),
    .dmaw_req_ready(dmaw_req_ready),
    .erw_req_valid(erw_req_valid),
    .erw_req_ready(erw_req_ready),
    .dma_rd_outstanding(u_dma.rd_outstanding),
    .dma_wr_outstanding(u_dma.wr_outstanding),
    .window_valid(u_cmdproc.u_dispatch.u_scoreboard.valid_reg),
    .window_waiting(u_cmdproc.u_dispatch.u_scoreboard.waiting),
    .window_head_go(u_cmdproc.u_dispatch.u_scoreboard.head_go),
    .sx_valid(sx_valid),
    .sx_ready(sx_ready),
    .sx_rows(sx_rows),
    .ln_valid(ln_valid),
    .ln_ready(ln_ready),
    .ln_rows(ln_rows),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .watchdog_taken(u_errmgr.in_valid[NUM_EV]),
    .ev_dropped(ev_dropped),
    .ecc_corr_inc(ecc_corr_inc),
    .flog_valid(flog_valid),
    .flog_class(flog_class),
    .errmgr_state(u_errmgr.state_reg),
    .job_active(job_active),
    .job_restart(job_restart),
    .retire_valid(retire_valid),
    .retire_status(retire_status),
    .sw_abort(sw_abort),
    .sw_engine_reset(sw_engine_reset)
);
