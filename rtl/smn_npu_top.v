`include "smn_defs.vh"

module smn_npu_top #(
    parameter NUM_PE     = 32,
    parameter PE_MULTS   = 32,
    parameter SPAD_DEPTH = 2048
) (
    input wire clk,
    input wire rst_n,

    input  wire [  `SMN_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [  `SMN_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`SMN_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [               1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [  `SMN_AXIL_AW-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [  `SMN_AXIL_DW-1:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,

    output wire [`SMN_AXI_IDW-1:0] m_axi_awid,
    output wire [ `SMN_AXI_AW-1:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [ `SMN_AXI_DW-1:0] m_axi_wdata,
    output wire [ `SMN_AXI_SW-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [`SMN_AXI_IDW-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    output wire [`SMN_AXI_IDW-1:0] m_axi_arid,
    output wire [ `SMN_AXI_AW-1:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    input  wire [`SMN_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `SMN_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,

    output wire irq_done,
    output wire irq_fault
);

  localparam PSUM_W = NUM_PE * `SMN_ACC_W;
  localparam NUM_EV = 5;
  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam DW = `SMN_AXI_DW;
  localparam WIDE_W = 2 * `SMN_AXI_DW;
  localparam SAT_INC_W = 8;

  localparam EV_CMDQ = 0;
  localparam EV_CMDPROC = 1;
  localparam EV_DMA = 2;
  localparam EV_SPAD = 3;
  localparam EV_ACCUM = 4;

  // resets and engine control
  wire                          engine_rst_n;
  wire                          engine_abort;
  wire                          write_gate_open;
  wire                          engine_halted;
  wire                          engine_resetting;
  wire                          sweep_done;

  // register file outputs
  wire                          cfg_enable;
  wire [                AW-1:0] cfg_ring_base;
  wire [   `SMN_RING_IDX_W-1:0] cfg_ring_size;
  wire [   `SMN_RING_IDX_W-1:0] ring_tail;
  wire                          ring_reset;
  wire                          ring_advance;
  wire [   `SMN_RING_IDX_W-1:0] ring_head_next;
  wire [   `SMN_RING_IDX_W-1:0] ring_head;
  wire [                   7:0] cfg_retry_limit;
  wire [                  31:0] cfg_watchdog;
  wire [                  31:0] cfg_axi_timeout;
  wire                          sw_engine_reset;
  wire                          sw_abort;

  // event collection
  wire [            NUM_EV-1:0] ev_valid;
  wire [NUM_EV*`SMN_CODE_W-1:0] ev_code;
  wire [NUM_EV*`SMN_UNIT_W-1:0] ev_unit;
  wire [         NUM_EV*AW-1:0] ev_addr;
  wire [            NUM_EV-1:0] ev_ready;
  wire [    `SMN_EV_DROP_W-1:0] ev_dropped;
  wire [                   1:0] accum_ev_dropped;
  wire                          spad_idle;

  // error rewrite
  wire                          erw_req_valid;
  wire                          erw_req_ready;
  wire [               SAW-1:0] erw_req_addr;

  // fault log
  wire                          flog_valid;
  wire [       `SMN_UNIT_W-1:0] flog_unit;
  wire [      `SMN_CLASS_W-1:0] flog_class;
  wire [       `SMN_CODE_W-1:0] flog_code;
  wire [                AW-1:0] flog_addr;
  wire [        `SMN_TAG_W-1:0] flog_job;
  wire [                   7:0] flog_attempt;
  wire                          flog_secondary;

  // job dispatch and retirement
  wire                          job_start;
  wire                          job_active;
  wire [        `SMN_TAG_W-1:0] job_tag;
  wire [                AW-1:0] job_prog_addr;
  wire [   `SMN_PROG_LEN_W-1:0] job_prog_len;
  wire [        `SMN_SEQ_W-1:0] job_seq_len;
  wire [     `SMN_HIDDEN_W-1:0] job_hidden;
  wire [      `SMN_HEADS_W-1:0] job_heads;
  wire [        `SMN_FFN_W-1:0] job_ffn;
  wire [       `SMN_MASK_W-1:0] job_mask;
  wire                          job_end;
  wire                          job_restart;
  wire                          retire_valid;
  wire [     `SMN_STATUS_W-1:0] retire_status;
  wire [                   7:0] retire_attempts;
  wire                          retire_record;
  wire [       `SMN_UNIT_W-1:0] retire_fault_unit;
  wire [       `SMN_CODE_W-1:0] retire_fault_code;
  wire [                AW-1:0] retire_fault_addr;
  wire                          retire_done;
  wire [     `SMN_STATUS_W-1:0] retire_done_status;
  wire [        `SMN_TAG_W-1:0] retire_done_tag;
  wire [                   7:0] retire_done_retries;
  wire [       `SMN_UNIT_W-1:0] retire_done_fault_unit;
  wire [       `SMN_CODE_W-1:0] retire_done_fault_code;

  // idle reports
  wire                          cmdq_idle;
  wire                          cmdproc_idle;
  wire                          dma_idle;
  wire                          array_idle;
  wire                          accum_idle;
  wire                          requant_idle;
  wire                          softmax_idle;
  wire                          layernorm_idle;

  // counters
  wire [         SAT_INC_W-1:0] sat_inc;
  wire [                   3:0] ecc_corr_inc;
  wire [               SAW-1:0] ecc_corr_addr;
  wire                          array_busy;
  wire                          gemm_active;

  // descriptor fetch
  wire                          cq_fetch_req_valid;
  wire                          cq_fetch_req_ready;
  wire [                AW-1:0] cq_fetch_req_addr;
  wire [                   3:0] cq_fetch_req_beats;
  wire                          cq_fetch_rsp_valid;
  wire [                DW-1:0] cq_fetch_rsp_data;
  wire                          cq_fetch_rsp_last;
  wire                          cq_fetch_rsp_err;

  // completion record write
  wire                          rec_valid;
  wire                          rec_ready;
  wire [                AW-1:0] rec_addr;
  wire [                DW-1:0] rec_data;
  wire                          rec_done;
  wire                          rec_err;
  wire                          rec_timeout;

  // program fetch
  wire                          pf_req_valid;
  wire                          pf_req_ready;
  wire [                AW-1:0] pf_req_addr;
  wire [                   3:0] pf_req_beats;
  wire                          pf_rsp_valid;
  wire [                DW-1:0] pf_rsp_data;
  wire                          pf_rsp_last;
  wire                          pf_rsp_err;

  // activation load and store
  wire                          ld_valid;
  wire                          ld_ready;
  wire [                AW-1:0] ld_mem_addr;
  wire [               SAW-1:0] ld_spad_addr;
  wire [                  15:0] ld_row_bytes;
  wire [                  15:0] ld_rows;
  wire [                  31:0] ld_mem_stride;
  wire [               SAW-1:0] ld_spad_stride;
  wire                          ld_done;
  wire                          st_valid;
  wire                          st_ready;
  wire [                AW-1:0] st_mem_addr;
  wire [               SAW-1:0] st_spad_addr;
  wire [                  15:0] st_row_bytes;
  wire [                  15:0] st_rows;
  wire [                  31:0] st_mem_stride;
  wire [               SAW-1:0] st_spad_stride;
  wire                          st_done;
  wire                          dma_st_read_done;

  // weight prefetch
  wire                          wt_valid;
  wire                          wt_ready;
  wire [                AW-1:0] wt_mem_addr;
  wire [               SAW-1:0] wt_spad_addr;
  wire [        `SMN_DIM_W+4:0] wt_payload_bytes;
  wire [                   7:0] wt_blocks;
  wire [                  15:0] wt_tag;
  wire [                  15:0] wt_first_block;
  wire                          wt_block_ok;
  wire                          wt_done;

  // tile commands
  wire                          tc_valid;
  wire                          tc_ready;
  wire [       `SMN_MODE_W-1:0] tc_mode;
  wire                          tc_bank;
  wire                          tc_first;
  wire                          tc_last;
  wire [               SAW-1:0] tc_w_addr;
  wire [                  15:0] tc_w_pitch;
  wire                          tc_bias_en;
  wire [               SAW-1:0] tc_bias_addr;
  wire [               SAW-1:0] tc_x_addr;
  wire [                  15:0] tc_x_pitch;
  wire [     `SMN_PSUM_ROW_W:0] tc_rows;
  wire [     `SMN_PSUM_ROW_W:0] tc_rows_valid;
  wire [                   5:0] tc_k_valid;
  wire [                   5:0] tc_n_valid;
  wire                          tc_loaded;

  // requantizer pass contexts
  wire                          rc_valid;
  wire                          rc_ready;
  wire                          rc_bank;
  wire [       `SMN_MODE_W-1:0] rc_mode;
  wire [               SAW-1:0] rc_dst_addr;
  wire [                  15:0] rc_dst_pitch;
  wire [     `SMN_PSUM_ROW_W:0] rc_rows_valid;
  wire [                   5:0] rc_cols_valid;
  wire [                  31:0] rc_factor;
  wire [                   5:0] rc_shift;
  wire                          rc_gelu;
  wire                          rc_gelu_load;
  wire                          rc_residual;
  wire [               SAW-1:0] rc_res_addr;
  wire [                   7:0] rc_res_scale;
  wire [                   5:0] rc_res_shift;
  wire                          rq_pass_done;

  // row steps
  wire                          sx_valid;
  wire                          sx_ready;
  wire [               SAW-1:0] sx_src_addr;
  wire [               SAW-1:0] sx_dst_addr;
  wire [                  15:0] sx_src_pitch;
  wire [                  15:0] sx_dst_pitch;
  wire [        `SMN_SEQ_W-1:0] sx_rows;
  wire [        `SMN_SEQ_W-1:0] sx_keys;
  wire                          sx_done;
  wire                          ln_valid;
  wire                          ln_ready;
  wire [               SAW-1:0] ln_src_addr;
  wire [               SAW-1:0] ln_dst_addr;
  wire [                  15:0] ln_src_pitch;
  wire [                  15:0] ln_dst_pitch;
  wire [        `SMN_SEQ_W-1:0] ln_rows;
  wire [     `SMN_HIDDEN_W-1:0] ln_hidden;
  wire [                  13:0] ln_gamma;
  wire [                  13:0] ln_beta;
  wire [                   5:0] ln_shift;
  wire                          ln_done;

  // array to accumulator
  wire                          ac_valid;
  wire                          ac_bank;
  wire [   `SMN_PSUM_ROW_W-1:0] ac_row;
  wire                          ac_first;
  wire                          ac_end;
  wire [            PSUM_W-1:0] ac_data;
  wire                          ac_bias_valid;
  wire                          ac_bias_bank;
  wire [            PSUM_W-1:0] ac_bias_data;
  wire [                   1:0] bank_free;

  // accumulator to requantizer
  wire [                   1:0] bank_full;
  wire                          ps_rd_valid;
  wire                          ps_rd_bank;
  wire [   `SMN_PSUM_ROW_W-1:0] ps_rd_row;
  wire [            PSUM_W-1:0] ps_rd_data;
  wire [            PSUM_W-1:0] ps_rd_bias;
  wire                          ps_release;
  wire                          ps_release_bank;

  // scratchpad ports
  wire                          str_req_valid;
  wire                          str_req_ready;
  wire [               SAW-1:0] str_req_addr;
  wire [                   3:0] str_req_lanes;
  wire                          str_rsp_valid;
  wire [                DW-1:0] str_rsp_data;
  wire                          str_rsp_poison;

  wire                          tld_req_valid;
  wire                          tld_req_ready;
  wire [               SAW-1:0] tld_req_addr;
  wire                          tld_req_wide;
  wire [                   7:0] tld_req_lanes;
  wire                          tld_rsp_valid;
  wire [            WIDE_W-1:0] tld_rsp_data;
  wire                          tld_rsp_poison;

  wire                          rqr_req_valid;
  wire                          rqr_req_ready;
  wire [               SAW-1:0] rqr_req_addr;
  wire                          rqr_rsp_valid;
  wire [                DW-1:0] rqr_rsp_data;
  wire                          rqr_rsp_poison;

  wire                          rqw_req_valid;
  wire                          rqw_req_ready;
  wire [               SAW-1:0] rqw_req_addr;
  wire [            WIDE_W-1:0] rqw_req_wdata;
  wire [          WIDE_W/8-1:0] rqw_req_wstrb;
  wire                          rqw_wack;

  wire                          smx_req_valid;
  wire                          smx_req_ready;
  wire                          smx_req_write;
  wire [               SAW-1:0] smx_req_addr;
  wire [                DW-1:0] smx_req_wdata;
  wire [              DW/8-1:0] smx_req_wstrb;
  wire                          smx_rsp_valid;
  wire [                DW-1:0] smx_rsp_data;
  wire                          smx_rsp_poison;
  wire                          smx_wack;

  wire                          lnm_req_valid;
  wire                          lnm_req_ready;
  wire                          lnm_req_write;
  wire [               SAW-1:0] lnm_req_addr;
  wire [            WIDE_W-1:0] lnm_req_wdata;
  wire [          WIDE_W/8-1:0] lnm_req_wstrb;
  wire                          lnm_rsp_valid;
  wire [            WIDE_W-1:0] lnm_rsp_data;
  wire                          lnm_rsp_poison;
  wire                          lnm_wack;

  wire                          dmaw_req_valid;
  wire                          dmaw_req_ready;
  wire [               SAW-1:0] dmaw_req_addr;
  wire [                DW-1:0] dmaw_req_wdata;
  wire                          dmaw_wack;

  wire                          dmar_req_valid;
  wire                          dmar_req_ready;
  wire [               SAW-1:0] dmar_req_addr;
  wire                          dmar_rsp_valid;
  wire [                DW-1:0] dmar_rsp_data;
  wire                          dmar_rsp_poison;


  // the scratchpad stalls a port whose events are not taken, so only the
  // accumulator, which cannot stall the array, ever counts a fault instead
  assign ev_dropped = {{(`SMN_EV_DROP_W - 2) {1'b0}}, accum_ev_dropped};

  smn_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .build_num_pe          (NUM_PE[7:0]),
      .build_pe_mults        (PE_MULTS[7:0]),
      .build_spad_depth      (SPAD_DEPTH[15:0]),
      .cfg_enable            (cfg_enable),
      .cfg_ring_base         (cfg_ring_base),
      .cfg_ring_size         (cfg_ring_size),
      .ring_tail             (ring_tail),
      .ring_reset            (ring_reset),
      .ring_head             (ring_head),
      .ring_advance          (ring_advance),
      .ring_head_next        (ring_head_next),
      .cfg_retry_limit       (cfg_retry_limit),
      .cfg_watchdog          (cfg_watchdog),
      .cfg_axi_timeout       (cfg_axi_timeout),
      .sw_engine_reset       (sw_engine_reset),
      .sw_abort              (sw_abort),
      .sweep_done            (sweep_done),
      .job_active            (job_active),
      .engine_halted         (engine_halted),
      .engine_resetting      (engine_resetting),
      .retire_done           (retire_done),
      .retire_done_status    (retire_done_status),
      .retire_done_tag       (retire_done_tag),
      .retire_done_retries   (retire_done_retries),
      .retire_done_fault_unit(retire_done_fault_unit),
      .retire_done_fault_code(retire_done_fault_code),
      .sat_inc               (sat_inc),
      .ecc_corr_inc          (ecc_corr_inc),
      .ecc_corr_addr         (ecc_corr_addr),
      .array_busy            (array_busy),
      .gemm_active           (gemm_active),
      .flog_valid            (flog_valid),
      .flog_unit             (flog_unit),
      .flog_class            (flog_class),
      .flog_code             (flog_code),
      .flog_addr             (flog_addr),
      .flog_job              (flog_job),
      .flog_attempt          (flog_attempt),
      .flog_secondary        (flog_secondary),
      .fault_dropped_inc     (ev_dropped),
      .irq_done              (irq_done),
      .irq_fault             (irq_fault)
  );

  smn_cmdq u_cmdq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .engine_rst_n          (engine_rst_n),
      .cfg_enable            (cfg_enable),
      .cfg_ring_base         (cfg_ring_base),
      .cfg_ring_size         (cfg_ring_size),
      .ring_tail             (ring_tail),
      .ring_reset            (ring_reset),
      .ring_head             (ring_head),
      .ring_advance          (ring_advance),
      .ring_head_next        (ring_head_next),
      .sweep_done            (sweep_done),
      .engine_halted         (engine_halted),
      .engine_resetting      (engine_resetting),
      .abort                 (engine_abort),
      .fetch_req_valid       (cq_fetch_req_valid),
      .fetch_req_ready       (cq_fetch_req_ready),
      .fetch_req_addr        (cq_fetch_req_addr),
      .fetch_req_beats       (cq_fetch_req_beats),
      .fetch_rsp_valid       (cq_fetch_rsp_valid),
      .fetch_rsp_data        (cq_fetch_rsp_data),
      .fetch_rsp_last        (cq_fetch_rsp_last),
      .fetch_rsp_err         (cq_fetch_rsp_err),
      .job_start             (job_start),
      .job_active            (job_active),
      .job_tag               (job_tag),
      .job_prog_addr         (job_prog_addr),
      .job_prog_len          (job_prog_len),
      .job_seq_len           (job_seq_len),
      .job_hidden            (job_hidden),
      .job_heads             (job_heads),
      .job_ffn               (job_ffn),
      .job_mask              (job_mask),
      .job_restart           (job_restart),
      .sat_inc               (sat_inc),
      .retire_valid          (retire_valid),
      .retire_status         (retire_status),
      .retire_attempts       (retire_attempts),
      .retire_record         (retire_record),
      .retire_fault_unit     (retire_fault_unit),
      .retire_fault_code     (retire_fault_code),
      .retire_fault_addr     (retire_fault_addr),
      .retire_done           (retire_done),
      .retire_done_status    (retire_done_status),
      .retire_done_tag       (retire_done_tag),
      .retire_done_retries   (retire_done_retries),
      .retire_done_fault_unit(retire_done_fault_unit),
      .retire_done_fault_code(retire_done_fault_code),
      .rec_valid             (rec_valid),
      .rec_ready             (rec_ready),
      .rec_addr              (rec_addr),
      .rec_data              (rec_data),
      .rec_done              (rec_done),
      .rec_err               (rec_err),
      .rec_timeout           (rec_timeout),
      .idle                  (cmdq_idle),
      .ev_valid              (ev_valid[EV_CMDQ]),
      .ev_code               (ev_code[EV_CMDQ*`SMN_CODE_W+:`SMN_CODE_W]),
      .ev_unit               (ev_unit[EV_CMDQ*`SMN_UNIT_W+:`SMN_UNIT_W]),
      .ev_addr               (ev_addr[EV_CMDQ*AW+:AW]),
      .ev_ready              (ev_ready[EV_CMDQ])
  );

  smn_errmgr #(
      .NUM_EV(NUM_EV)
  ) u_errmgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ev_valid         (ev_valid),
      .ev_code          (ev_code),
      .ev_unit          (ev_unit),
      .ev_addr          (ev_addr),
      .ev_ready         (ev_ready),
      .ev_dropped       (ev_dropped),
      .cfg_retry_limit  (cfg_retry_limit),
      .cfg_watchdog     (cfg_watchdog),
      .sw_abort         (sw_abort),
      .sw_engine_reset  (sw_engine_reset),
      .job_active       (job_active),
      .job_tag          (job_tag),
      .job_end          (job_end),
      .job_restart      (job_restart),
      .cmdq_idle        (cmdq_idle),
      .cmdproc_idle     (cmdproc_idle && softmax_idle && layernorm_idle),
      .dma_idle         (dma_idle),
      .array_idle       (array_idle),
      .accum_idle       (accum_idle),
      .requant_idle     (requant_idle),
      .spad_idle        (spad_idle),
      .sweep_done       (sweep_done),
      .erw_req_valid    (erw_req_valid),
      .erw_req_ready    (erw_req_ready),
      .erw_req_addr     (erw_req_addr),
      .engine_abort     (engine_abort),
      .write_gate_open  (write_gate_open),
      .engine_rst_n     (engine_rst_n),
      .engine_halted    (engine_halted),
      .engine_resetting (engine_resetting),
      .retire_valid     (retire_valid),
      .retire_status    (retire_status),
      .retire_attempts  (retire_attempts),
      .retire_record    (retire_record),
      .retire_fault_unit(retire_fault_unit),
      .retire_fault_code(retire_fault_code),
      .retire_fault_addr(retire_fault_addr),
      .retire_done      (retire_done),
      .flog_valid       (flog_valid),
      .flog_unit        (flog_unit),
      .flog_class       (flog_class),
      .flog_code        (flog_code),
      .flog_addr        (flog_addr),
      .flog_job         (flog_job),
      .flog_attempt     (flog_attempt),
      .flog_secondary   (flog_secondary)
  );

  smn_cmdproc #(
      .NUM_PE       (NUM_PE),
      .PE_MULTS     (PE_MULTS),
      .SPAD_DEPTH   (SPAD_DEPTH),
      .HAS_SOFTMAX  (1),
      .HAS_LAYERNORM(1)
  ) u_cmdproc (
      .clk             (clk),
      .rst_n           (engine_rst_n),
      .job_start       (job_start),
      .job_tag         (job_tag),
      .job_prog_addr   (job_prog_addr),
      .job_prog_len    (job_prog_len),
      .job_seq_len     (job_seq_len),
      .job_hidden      (job_hidden),
      .job_heads       (job_heads),
      .job_ffn         (job_ffn),
      .job_mask        (job_mask),
      .job_end         (job_end),
      .job_restart     (job_restart),
      .abort           (engine_abort),
      .idle            (cmdproc_idle),
      .gemm_active     (gemm_active),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_addr     (pf_req_addr),
      .pf_req_beats    (pf_req_beats),
      .pf_rsp_valid    (pf_rsp_valid),
      .pf_rsp_data     (pf_rsp_data),
      .pf_rsp_last     (pf_rsp_last),
      .pf_rsp_err      (pf_rsp_err),
      .ld_valid        (ld_valid),
      .ld_ready        (ld_ready),
      .ld_mem_addr     (ld_mem_addr),
      .ld_spad_addr    (ld_spad_addr),
      .ld_row_bytes    (ld_row_bytes),
      .ld_rows         (ld_rows),
      .ld_mem_stride   (ld_mem_stride),
      .ld_spad_stride  (ld_spad_stride),
      .ld_done         (ld_done),
      .st_valid        (st_valid),
      .st_ready        (st_ready),
      .st_mem_addr     (st_mem_addr),
      .st_spad_addr    (st_spad_addr),
      .st_row_bytes    (st_row_bytes),
      .st_rows         (st_rows),
      .st_mem_stride   (st_mem_stride),
      .st_spad_stride  (st_spad_stride),
      .st_read_done    (dma_st_read_done),
      .st_done         (st_done),
      .wt_valid        (wt_valid),
      .wt_ready        (wt_ready),
      .wt_mem_addr     (wt_mem_addr),
      .wt_spad_addr    (wt_spad_addr),
      .wt_payload_bytes(wt_payload_bytes),
      .wt_blocks       (wt_blocks),
      .wt_tag          (wt_tag),
      .wt_first_block  (wt_first_block),
      .wt_block_ok     (wt_block_ok),
      .wt_done         (wt_done),
      .tc_valid        (tc_valid),
      .tc_ready        (tc_ready),
      .tc_mode         (tc_mode),
      .tc_bank         (tc_bank),
      .tc_first        (tc_first),
      .tc_last         (tc_last),
      .tc_w_addr       (tc_w_addr),
      .tc_w_pitch      (tc_w_pitch),
      .tc_bias_en      (tc_bias_en),
      .tc_bias_addr    (tc_bias_addr),
      .tc_x_addr       (tc_x_addr),
      .tc_x_pitch      (tc_x_pitch),
      .tc_rows         (tc_rows),
      .tc_rows_valid   (tc_rows_valid),
      .tc_k_valid      (tc_k_valid),
      .tc_n_valid      (tc_n_valid),
      .tc_loaded       (tc_loaded),
      .rc_valid        (rc_valid),
      .rc_ready        (rc_ready),
      .rc_bank         (rc_bank),
      .rc_mode         (rc_mode),
      .rc_dst_addr     (rc_dst_addr),
      .rc_dst_pitch    (rc_dst_pitch),
      .rc_rows_valid   (rc_rows_valid),
      .rc_cols_valid   (rc_cols_valid),
      .rc_factor       (rc_factor),
      .rc_shift        (rc_shift),
      .rc_gelu         (rc_gelu),
      .rc_gelu_load    (rc_gelu_load),
      .rc_residual     (rc_residual),
      .rc_res_addr     (rc_res_addr),
      .rc_res_scale    (rc_res_scale),
      .rc_res_shift    (rc_res_shift),
      .rq_pass_done    (rq_pass_done),
      .sx_valid        (sx_valid),
      .sx_ready        (sx_ready),
      .sx_src_addr     (sx_src_addr),
      .sx_dst_addr     (sx_dst_addr),
      .sx_src_pitch    (sx_src_pitch),
      .sx_dst_pitch    (sx_dst_pitch),
      .sx_rows         (sx_rows),
      .sx_keys         (sx_keys),
      .sx_done         (sx_done),
      .ln_valid        (ln_valid),
      .ln_ready        (ln_ready),
      .ln_src_addr     (ln_src_addr),
      .ln_dst_addr     (ln_dst_addr),
      .ln_src_pitch    (ln_src_pitch),
      .ln_dst_pitch    (ln_dst_pitch),
      .ln_rows         (ln_rows),
      .ln_hidden       (ln_hidden),
      .ln_gamma        (ln_gamma),
      .ln_beta         (ln_beta),
      .ln_shift        (ln_shift),
      .ln_done         (ln_done),
      .ev_valid        (ev_valid[EV_CMDPROC]),
      .ev_ready        (ev_ready[EV_CMDPROC]),
      .ev_code         (ev_code[EV_CMDPROC*`SMN_CODE_W+:`SMN_CODE_W]),
      .ev_unit         (ev_unit[EV_CMDPROC*`SMN_UNIT_W+:`SMN_UNIT_W]),
      .ev_addr         (ev_addr[EV_CMDPROC*AW+:AW])
  );

  smn_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .engine_rst_n    (engine_rst_n),
      .cfg_axi_timeout (cfg_axi_timeout),
      .abort           (engine_abort),
      .write_gate_open (write_gate_open),
      .idle            (dma_idle),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .dq_req_valid    (cq_fetch_req_valid),
      .dq_req_ready    (cq_fetch_req_ready),
      .dq_req_addr     (cq_fetch_req_addr),
      .dq_req_beats    (cq_fetch_req_beats),
      .dq_rsp_valid    (cq_fetch_rsp_valid),
      .dq_rsp_data     (cq_fetch_rsp_data),
      .dq_rsp_last     (cq_fetch_rsp_last),
      .dq_rsp_err      (cq_fetch_rsp_err),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_addr     (pf_req_addr),
      .pf_req_beats    (pf_req_beats),
      .pf_rsp_valid    (pf_rsp_valid),
      .pf_rsp_data     (pf_rsp_data),
      .pf_rsp_last     (pf_rsp_last),
      .pf_rsp_err      (pf_rsp_err),
      .ld_valid        (ld_valid),
      .ld_ready        (ld_ready),
      .ld_mem_addr     (ld_mem_addr),
      .ld_spad_addr    (ld_spad_addr),
      .ld_row_bytes    (ld_row_bytes),
      .ld_rows         (ld_rows),
      .ld_mem_stride   (ld_mem_stride),
      .ld_spad_stride  (ld_spad_stride),
      .ld_done         (ld_done),
      .st_valid        (st_valid),
      .st_ready        (st_ready),
      .st_mem_addr     (st_mem_addr),
      .st_spad_addr    (st_spad_addr),
      .st_row_bytes    (st_row_bytes),
      .st_rows         (st_rows),
      .st_mem_stride   (st_mem_stride),
      .st_spad_stride  (st_spad_stride),
      .st_read_done    (dma_st_read_done),
      .st_done         (st_done),
      .wt_valid        (wt_valid),
      .wt_ready        (wt_ready),
      .wt_mem_addr     (wt_mem_addr),
      .wt_spad_addr    (wt_spad_addr),
      .wt_payload_bytes(wt_payload_bytes),
      .wt_blocks       (wt_blocks),
      .wt_tag          (wt_tag),
      .wt_first_block  (wt_first_block),
      .wt_block_ok     (wt_block_ok),
      .wt_done         (wt_done),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_addr        (rec_addr),
      .rec_data        (rec_data),
      .rec_done        (rec_done),
      .rec_err         (rec_err),
      .rec_timeout     (rec_timeout),
      .spw_req_valid   (dmaw_req_valid),
      .spw_req_ready   (dmaw_req_ready),
      .spw_req_addr    (dmaw_req_addr),
      .spw_req_wdata   (dmaw_req_wdata),
      .spw_wack        (dmaw_wack),
      .spr_req_valid   (dmar_req_valid),
      .spr_req_ready   (dmar_req_ready),
      .spr_req_addr    (dmar_req_addr),
      .spr_rsp_valid   (dmar_rsp_valid),
      .spr_rsp_data    (dmar_rsp_data),
      .spr_rsp_poison  (dmar_rsp_poison),
      .ev_valid        (ev_valid[EV_DMA]),
      .ev_code         (ev_code[EV_DMA*`SMN_CODE_W+:`SMN_CODE_W]),
      .ev_unit         (ev_unit[EV_DMA*`SMN_UNIT_W+:`SMN_UNIT_W]),
      .ev_addr         (ev_addr[EV_DMA*AW+:AW]),
      .ev_ready        (ev_ready[EV_DMA])
  );

  smn_spad #(
      .SPAD_DEPTH(SPAD_DEPTH)
  ) u_spad (
      .clk            (clk),
      .rst_n          (engine_rst_n),
      .sweep_done     (sweep_done),
      .str_req_valid  (str_req_valid),
      .str_req_ready  (str_req_ready),
      .str_req_addr   (str_req_addr),
      .str_req_lanes  (str_req_lanes),
      .str_rsp_valid  (str_rsp_valid),
      .str_rsp_data   (str_rsp_data),
      .str_rsp_poison (str_rsp_poison),
      .tld_req_valid  (tld_req_valid),
      .tld_req_ready  (tld_req_ready),
      .tld_req_addr   (tld_req_addr),
      .tld_req_wide   (tld_req_wide),
      .tld_req_lanes  (tld_req_lanes),
      .tld_rsp_valid  (tld_rsp_valid),
      .tld_rsp_data   (tld_rsp_data),
      .tld_rsp_poison (tld_rsp_poison),
      .rqr_req_valid  (rqr_req_valid),
      .rqr_req_ready  (rqr_req_ready),
      .rqr_req_addr   (rqr_req_addr),
      .rqr_rsp_valid  (rqr_rsp_valid),
      .rqr_rsp_data   (rqr_rsp_data),
      .rqr_rsp_poison (rqr_rsp_poison),
      .rqw_req_valid  (rqw_req_valid),
      .rqw_req_ready  (rqw_req_ready),
      .rqw_req_addr   (rqw_req_addr),
      .rqw_req_wdata  (rqw_req_wdata),
      .rqw_req_wstrb  (rqw_req_wstrb),
      .rqw_wack       (rqw_wack),
      .smx_req_valid  (smx_req_valid),
      .smx_req_ready  (smx_req_ready),
      .smx_req_write  (smx_req_write),
      .smx_req_addr   (smx_req_addr),
      .smx_req_wdata  (smx_req_wdata),
      .smx_req_wstrb  (smx_req_wstrb),
      .smx_rsp_valid  (smx_rsp_valid),
      .smx_rsp_data   (smx_rsp_data),
      .smx_rsp_poison (smx_rsp_poison),
      .smx_wack       (smx_wack),
      .lnm_req_valid  (lnm_req_valid),
      .lnm_req_ready  (lnm_req_ready),
      .lnm_req_write  (lnm_req_write),
      .lnm_req_addr   (lnm_req_addr),
      .lnm_req_wdata  (lnm_req_wdata),
      .lnm_req_wstrb  (lnm_req_wstrb),
      .lnm_rsp_valid  (lnm_rsp_valid),
      .lnm_rsp_data   (lnm_rsp_data),
      .lnm_rsp_poison (lnm_rsp_poison),
      .lnm_wack       (lnm_wack),
      .dmaw_req_valid (dmaw_req_valid),
      .dmaw_req_ready (dmaw_req_ready),
      .dmaw_req_addr  (dmaw_req_addr),
      .dmaw_req_wdata (dmaw_req_wdata),
      .dmaw_wack      (dmaw_wack),
      .dmar_req_valid (dmar_req_valid),
      .dmar_req_ready (dmar_req_ready),
      .dmar_req_addr  (dmar_req_addr),
      .dmar_rsp_valid (dmar_rsp_valid),
      .dmar_rsp_data  (dmar_rsp_data),
      .dmar_rsp_poison(dmar_rsp_poison),
      .erw_req_valid  (erw_req_valid),
      .erw_req_ready  (erw_req_ready),
      .erw_req_addr   (erw_req_addr),
      .ecc_corr_inc   (ecc_corr_inc),
      .ecc_corr_addr  (ecc_corr_addr),
      .ev_valid       (ev_valid[EV_SPAD]),
      .ev_ready       (ev_ready[EV_SPAD]),
      .ev_code        (ev_code[EV_SPAD*`SMN_CODE_W+:`SMN_CODE_W]),
      .ev_unit        (ev_unit[EV_SPAD*`SMN_UNIT_W+:`SMN_UNIT_W]),
      .ev_addr        (ev_addr[EV_SPAD*AW+:AW]),
      .idle           (spad_idle)
  );

  smn_softmax u_softmax (
      .clk           (clk),
      .rst_n         (engine_rst_n),
      .abort         (engine_abort),
      .idle          (softmax_idle),
      .sx_valid      (sx_valid),
      .sx_ready      (sx_ready),
      .sx_src_addr   (sx_src_addr),
      .sx_dst_addr   (sx_dst_addr),
      .sx_src_pitch  (sx_src_pitch),
      .sx_dst_pitch  (sx_dst_pitch),
      .sx_rows       (sx_rows),
      .sx_keys       (sx_keys),
      .sx_done       (sx_done),
      .job_mask      (job_mask),
      .smx_req_valid (smx_req_valid),
      .smx_req_ready (smx_req_ready),
      .smx_req_write (smx_req_write),
      .smx_req_addr  (smx_req_addr),
      .smx_req_wdata (smx_req_wdata),
      .smx_req_wstrb (smx_req_wstrb),
      .smx_rsp_valid (smx_rsp_valid),
      .smx_rsp_data  (smx_rsp_data),
      .smx_rsp_poison(smx_rsp_poison),
      .smx_wack      (smx_wack)
  );

  smn_layernorm u_layernorm (
      .clk           (clk),
      .rst_n         (engine_rst_n),
      .abort         (engine_abort),
      .idle          (layernorm_idle),
      .ln_valid      (ln_valid),
      .ln_ready      (ln_ready),
      .ln_src_addr   (ln_src_addr),
      .ln_dst_addr   (ln_dst_addr),
      .ln_src_pitch  (ln_src_pitch),
      .ln_dst_pitch  (ln_dst_pitch),
      .ln_rows       (ln_rows),
      .ln_hidden     (ln_hidden),
      .ln_gamma      (ln_gamma),
      .ln_beta       (ln_beta),
      .ln_shift      (ln_shift),
      .ln_done       (ln_done),
      .lnm_req_valid (lnm_req_valid),
      .lnm_req_ready (lnm_req_ready),
      .lnm_req_write (lnm_req_write),
      .lnm_req_addr  (lnm_req_addr),
      .lnm_req_wdata (lnm_req_wdata),
      .lnm_req_wstrb (lnm_req_wstrb),
      .lnm_rsp_valid (lnm_rsp_valid),
      .lnm_rsp_data  (lnm_rsp_data),
      .lnm_rsp_poison(lnm_rsp_poison),
      .lnm_wack      (lnm_wack)
  );

  smn_array #(
      .NUM_PE  (NUM_PE),
      .PE_MULTS(PE_MULTS)
  ) u_array (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .abort        (engine_abort),
      .idle         (array_idle),
      .busy         (array_busy),
      .tc_valid     (tc_valid),
      .tc_ready     (tc_ready),
      .tc_mode      (tc_mode),
      .tc_bank      (tc_bank),
      .tc_first     (tc_first),
      .tc_last      (tc_last),
      .tc_w_addr    (tc_w_addr),
      .tc_w_pitch   (tc_w_pitch),
      .tc_bias_en   (tc_bias_en),
      .tc_bias_addr (tc_bias_addr),
      .tc_x_addr    (tc_x_addr),
      .tc_x_pitch   (tc_x_pitch),
      .tc_rows      (tc_rows),
      .tc_rows_valid(tc_rows_valid),
      .tc_k_valid   (tc_k_valid),
      .tc_n_valid   (tc_n_valid),
      .tc_loaded    (tc_loaded),
      .bank_free    (bank_free),
      .ac_valid     (ac_valid),
      .ac_bank      (ac_bank),
      .ac_row       (ac_row),
      .ac_first     (ac_first),
      .ac_end       (ac_end),
      .ac_data      (ac_data),
      .ac_bias_valid(ac_bias_valid),
      .ac_bias_bank (ac_bias_bank),
      .ac_bias_data (ac_bias_data),
      .str_req_valid(str_req_valid),
      .str_req_ready(str_req_ready),
      .str_req_addr (str_req_addr),
      .str_req_lanes(str_req_lanes),
      .str_rsp_valid(str_rsp_valid),
      .str_rsp_data (str_rsp_data),
      .tld_req_valid(tld_req_valid),
      .tld_req_ready(tld_req_ready),
      .tld_req_addr (tld_req_addr),
      .tld_req_wide (tld_req_wide),
      .tld_req_lanes(tld_req_lanes),
      .tld_rsp_valid(tld_rsp_valid),
      .tld_rsp_data (tld_rsp_data)
  );

  smn_accum #(
      .NUM_PE(NUM_PE)
  ) u_accum (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .abort        (engine_abort),
      .idle         (accum_idle),
      .ac_valid     (ac_valid),
      .ac_bank      (ac_bank),
      .ac_row       (ac_row),
      .ac_first     (ac_first),
      .ac_end       (ac_end),
      .ac_data      (ac_data),
      .ac_bias_valid(ac_bias_valid),
      .ac_bias_bank (ac_bias_bank),
      .ac_bias_data (ac_bias_data),
      .bank_free    (bank_free),
      .bank_full    (bank_full),
      .rd_valid     (ps_rd_valid),
      .rd_bank      (ps_rd_bank),
      .rd_row       (ps_rd_row),
      .rd_data      (ps_rd_data),
      .rd_bias      (ps_rd_bias),
      .release_valid(ps_release),
      .release_bank (ps_release_bank),
      .ev_valid     (ev_valid[EV_ACCUM]),
      .ev_ready     (ev_ready[EV_ACCUM]),
      .ev_code      (ev_code[EV_ACCUM*`SMN_CODE_W+:`SMN_CODE_W]),
      .ev_unit      (ev_unit[EV_ACCUM*`SMN_UNIT_W+:`SMN_UNIT_W]),
      .ev_addr      (ev_addr[EV_ACCUM*AW+:AW]),
      .ev_dropped   (accum_ev_dropped)
  );

  smn_requant #(
      .NUM_PE   (NUM_PE),
      .SAT_INC_W(SAT_INC_W)
  ) u_requant (
      .clk            (clk),
      .rst_n          (engine_rst_n),
      .abort          (engine_abort),
      .idle           (requant_idle),
      .rc_valid       (rc_valid),
      .rc_ready       (rc_ready),
      .rc_bank        (rc_bank),
      .rc_mode        (rc_mode),
      .rc_dst_addr    (rc_dst_addr),
      .rc_dst_pitch   (rc_dst_pitch),
      .rc_rows_valid  (rc_rows_valid),
      .rc_cols_valid  (rc_cols_valid),
      .rc_factor      (rc_factor),
      .rc_shift       (rc_shift),
      .rc_gelu        (rc_gelu),
      .rc_gelu_load   (rc_gelu_load),
      .rc_residual    (rc_residual),
      .rc_res_addr    (rc_res_addr),
      .rc_res_scale   (rc_res_scale),
      .rc_res_shift   (rc_res_shift),
      .pass_done      (rq_pass_done),
      .bank_full      (bank_full),
      .ps_rd_valid    (ps_rd_valid),
      .ps_rd_bank     (ps_rd_bank),
      .ps_rd_row      (ps_rd_row),
      .ps_rd_data     (ps_rd_data),
      .ps_rd_bias     (ps_rd_bias),
      .ps_release     (ps_release),
      .ps_release_bank(ps_release_bank),
      .rqr_req_valid  (rqr_req_valid),
      .rqr_req_ready  (rqr_req_ready),
      .rqr_req_addr   (rqr_req_addr),
      .rqr_rsp_valid  (rqr_rsp_valid),
      .rqr_rsp_data   (rqr_rsp_data),
      .rqr_rsp_poison (rqr_rsp_poison),
      .rqw_req_valid  (rqw_req_valid),
      .rqw_req_ready  (rqw_req_ready),
      .rqw_req_addr   (rqw_req_addr),
      .rqw_req_wdata  (rqw_req_wdata),
      .rqw_req_wstrb  (rqw_req_wstrb),
      .rqw_wack       (rqw_wack),
      .sat_inc        (sat_inc)
  );

endmodule
