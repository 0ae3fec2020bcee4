`include "smn_defs.vh"

module smn_ctrl_tb (
    input wire clk,
    input wire rst_n,

    input  wire [  `SMN_AXIL_AW-1:0] s_axil_awaddr,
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
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [  `SMN_AXIL_DW-1:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire                      irq_done,
    output wire                      irq_fault,

    output wire                   fetch_req_valid,
    input  wire                   fetch_req_ready,
    output wire [`SMN_AXI_AW-1:0] fetch_req_addr,
    output wire [            3:0] fetch_req_beats,
    input  wire                   fetch_rsp_valid,
    input  wire [`SMN_AXI_DW-1:0] fetch_rsp_data,
    input  wire                   fetch_rsp_last,
    input  wire                   fetch_rsp_err,

    output wire                   rec_valid,
    input  wire                   rec_ready,
    output wire [`SMN_AXI_AW-1:0] rec_addr,
    output wire [`SMN_AXI_DW-1:0] rec_data,
    input  wire                   rec_done,
    input  wire                   rec_err,

    output wire                       job_start,
    output wire                       job_active,
    output wire [     `SMN_TAG_W-1:0] job_tag,
    output wire [    `SMN_AXI_AW-1:0] job_prog_addr,
    output wire [`SMN_PROG_LEN_W-1:0] job_prog_len,
    output wire [     `SMN_SEQ_W-1:0] job_seq_len,
    output wire [  `SMN_HIDDEN_W-1:0] job_hidden,
    output wire [   `SMN_HEADS_W-1:0] job_heads,
    output wire [     `SMN_FFN_W-1:0] job_ffn,
    output wire [    `SMN_MASK_W-1:0] job_mask,
    input  wire                       job_end,
    output wire                       job_restart,
    output wire                       retire_valid,
    output wire                       retire_done,
    output wire [  `SMN_STATUS_W-1:0] retire_done_status,
    output wire [     `SMN_TAG_W-1:0] retire_done_tag,
    output wire [                7:0] retire_done_retries,
    output wire [    `SMN_UNIT_W-1:0] retire_done_fault_unit,
    output wire [    `SMN_CODE_W-1:0] retire_done_fault_code,
    output wire [`SMN_RING_IDX_W-1:0] ring_head,

    output wire engine_abort,
    output wire write_gate_open,
    output wire engine_rst_n,
    output wire engine_halted,
    output wire engine_resetting,
    output wire sw_engine_reset,
    output wire [31:0] cfg_axi_timeout,

    input wire cmdproc_idle,
    input wire dma_idle,
    input wire array_idle,
    input wire accum_idle,
    input wire requant_idle,
    input wire spad_idle,
    input wire sweep_done,

    input  wire [               5:0] unit_ev_valid,
    input  wire [ 6*`SMN_CODE_W-1:0] unit_ev_code,
    input  wire [ 6*`SMN_UNIT_W-1:0] unit_ev_unit,
    input  wire [ 6*`SMN_AXI_AW-1:0] unit_ev_addr,
    output wire [               5:0] unit_ev_ready,
    output wire                      cmdq_ev_valid,
    output wire                      cmdq_ev_ready,
    output wire                      watchdog_taken,
    output wire                      fault_logged,
    input  wire [`SMN_EV_DROP_W-1:0] ev_dropped,

    output wire                    erw_req_valid,
    input  wire                    erw_req_ready,
    output wire [`SMN_SPAD_AW-1:0] erw_req_addr,

    input wire [             7:0] sat_inc,
    input wire [             3:0] ecc_corr_inc,
    input wire [`SMN_SPAD_AW-1:0] ecc_corr_addr,
    input wire                    array_busy,
    input wire                    gemm_active
);

  localparam NUM_EV = 7;
  localparam AW = `SMN_AXI_AW;

  wire                          cfg_enable;
  wire [                AW-1:0] cfg_ring_base;
  wire [   `SMN_RING_IDX_W-1:0] cfg_ring_size;
  wire [   `SMN_RING_IDX_W-1:0] ring_tail;
  wire                          ring_reset;
  wire                          ring_advance;
  wire [   `SMN_RING_IDX_W-1:0] ring_head_next;
  wire [                   7:0] cfg_retry_limit;
  wire [                  31:0] cfg_watchdog;
  wire                          sw_abort;
  wire [            NUM_EV-1:0] ev_valid;
  wire [NUM_EV*`SMN_CODE_W-1:0] ev_code;
  wire [NUM_EV*`SMN_UNIT_W-1:0] ev_unit;
  wire [         NUM_EV*AW-1:0] ev_addr;
  wire [            NUM_EV-1:0] ev_ready;
  wire                          flog_valid;
  wire [       `SMN_UNIT_W-1:0] flog_unit;
  wire [      `SMN_CLASS_W-1:0] flog_class;
  wire [       `SMN_CODE_W-1:0] flog_code;
  wire [                AW-1:0] flog_addr;
  wire [        `SMN_TAG_W-1:0] flog_job;
  wire [                   7:0] flog_attempt;
  wire                          flog_secondary;
  wire [     `SMN_STATUS_W-1:0] retire_status;
  wire [                   7:0] retire_attempts;
  wire                          retire_record;
  wire [       `SMN_UNIT_W-1:0] retire_fault_unit;
  wire [       `SMN_CODE_W-1:0] retire_fault_code;
  wire [                AW-1:0] retire_fault_addr;
  wire                          cmdq_idle;

  // the command queue is event source 0, the harness drives the others
  assign ev_valid[NUM_EV-1:1] = unit_ev_valid;
  assign ev_code[NUM_EV*`SMN_CODE_W-1:`SMN_CODE_W] = unit_ev_code;
  assign ev_unit[NUM_EV*`SMN_UNIT_W-1:`SMN_UNIT_W] = unit_ev_unit;
  assign ev_addr[NUM_EV*AW-1:AW] = unit_ev_addr;
  assign unit_ev_ready = ev_ready[NUM_EV-1:1];
  assign cmdq_ev_valid = ev_valid[0];
  assign cmdq_ev_ready = ev_ready[0];
  assign fault_logged = flog_valid;

  // the watchdog is the error manager's own source, seen here for the log model
  assign watchdog_taken = u_errmgr.in_valid[NUM_EV];

  smn_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (3'd0),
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
      .s_axil_arprot         (3'd0),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .build_num_pe          (8'd32),
      .build_pe_mults        (8'd32),
      .build_spad_depth      (16'd2048),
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
      .fetch_req_valid       (fetch_req_valid),
      .fetch_req_ready       (fetch_req_ready),
      .fetch_req_addr        (fetch_req_addr),
      .fetch_req_beats       (fetch_req_beats),
      .fetch_rsp_valid       (fetch_rsp_valid),
      .fetch_rsp_data        (fetch_rsp_data),
      .fetch_rsp_last        (fetch_rsp_last),
      .fetch_rsp_err         (fetch_rsp_err),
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
      .rec_timeout           (1'b0),
      .idle                  (cmdq_idle),
      .ev_valid              (ev_valid[0]),
      .ev_code               (ev_code[0+:`SMN_CODE_W]),
      .ev_unit               (ev_unit[0+:`SMN_UNIT_W]),
      .ev_addr               (ev_addr[0+:AW]),
      .ev_ready              (ev_ready[0])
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
      .cmdproc_idle     (cmdproc_idle),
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

endmodule
