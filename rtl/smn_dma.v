`include "smn_defs.vh"

module smn_dma (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        engine_rst_n,
    input  wire [31:0] cfg_axi_timeout,
    // abort is the engine-wide port name, also a C library symbol in the simulation model
    // verilator lint_off SYMRSVDWORD
    input  wire        abort,
    // verilator lint_on SYMRSVDWORD
    input  wire        write_gate_open,
    output wire        idle,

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

    input  wire                   dq_req_valid,
    output wire                   dq_req_ready,
    input  wire [`SMN_AXI_AW-1:0] dq_req_addr,
    input  wire [            3:0] dq_req_beats,
    output wire                   dq_rsp_valid,
    output wire [`SMN_AXI_DW-1:0] dq_rsp_data,
    output wire                   dq_rsp_last,
    output wire                   dq_rsp_err,
    input  wire                   pf_req_valid,
    output wire                   pf_req_ready,
    input  wire [`SMN_AXI_AW-1:0] pf_req_addr,
    input  wire [            3:0] pf_req_beats,
    output wire                   pf_rsp_valid,
    output wire [`SMN_AXI_DW-1:0] pf_rsp_data,
    output wire                   pf_rsp_last,
    output wire                   pf_rsp_err,

    input  wire                    ld_valid,
    output wire                    ld_ready,
    input  wire [ `SMN_AXI_AW-1:0] ld_mem_addr,
    input  wire [`SMN_SPAD_AW-1:0] ld_spad_addr,
    input  wire [            15:0] ld_row_bytes,
    input  wire [            15:0] ld_rows,
    input  wire [            31:0] ld_mem_stride,
    input  wire [`SMN_SPAD_AW-1:0] ld_spad_stride,
    output wire                    ld_done,
    input  wire                    st_valid,
    output wire                    st_ready,
    input  wire [ `SMN_AXI_AW-1:0] st_mem_addr,
    input  wire [`SMN_SPAD_AW-1:0] st_spad_addr,
    input  wire [            15:0] st_row_bytes,
    input  wire [            15:0] st_rows,
    input  wire [            31:0] st_mem_stride,
    input  wire [`SMN_SPAD_AW-1:0] st_spad_stride,
    output wire                    st_read_done,
    output wire                    st_done,

    input  wire                    wt_valid,
    output wire                    wt_ready,
    input  wire [ `SMN_AXI_AW-1:0] wt_mem_addr,
    input  wire [`SMN_SPAD_AW-1:0] wt_spad_addr,
    input  wire [  `SMN_DIM_W+4:0] wt_payload_bytes,
    input  wire [             7:0] wt_blocks,
    input  wire [            15:0] wt_tag,
    input  wire [            15:0] wt_first_block,
    output wire                    wt_block_ok,
    output wire                    wt_done,

    input  wire                   rec_valid,
    output wire                   rec_ready,
    input  wire [`SMN_AXI_AW-1:0] rec_addr,
    input  wire [`SMN_AXI_DW-1:0] rec_data,
    output wire                   rec_done,
    output wire                   rec_err,
    output wire                   rec_timeout,

    output wire                    spw_req_valid,
    input  wire                    spw_req_ready,
    output wire [`SMN_SPAD_AW-1:0] spw_req_addr,
    output wire [ `SMN_AXI_DW-1:0] spw_req_wdata,
    input  wire                    spw_wack,
    output wire                    spr_req_valid,
    input  wire                    spr_req_ready,
    output wire [`SMN_SPAD_AW-1:0] spr_req_addr,
    input  wire                    spr_rsp_valid,
    input  wire [ `SMN_AXI_DW-1:0] spr_rsp_data,
    input  wire                    spr_rsp_poison,

    output wire                   ev_valid,
    output wire [`SMN_CODE_W-1:0] ev_code,
    output wire [`SMN_UNIT_W-1:0] ev_unit,
    output wire [`SMN_AXI_AW-1:0] ev_addr,
    input  wire                   ev_ready
);

  localparam AW = `SMN_AXI_AW;
  localparam CW = `SMN_CODE_W;
  localparam NUM_SLOTS = 5;
  localparam EV_DEPTH = 4;
  // the DMA's codes (0x22 to 0x27 and 0x40) leave bits 7, 4 and 3 clear, and
  // only the other five are queued
  localparam QUEUE_CODE_W = 5;
  localparam EV_W = QUEUE_CODE_W + AW;
  localparam OPEN_W = 6;
  localparam [OPEN_W-1:0] OPEN_MAX = {OPEN_W{1'b1}};

  reg     [            31:0] now_reg;

  wire    [             2:0] rd_ev_pending;
  wire    [        3*CW-1:0] rd_ev_codes;
  wire    [        3*AW-1:0] rd_ev_addrs;
  wire    [             1:0] wr_ev_pending;
  wire    [        2*CW-1:0] wr_ev_codes;
  wire    [        2*AW-1:0] wr_ev_addrs;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             2:0] rd_orphans;
  wire    [             1:0] wr_orphans;
  wire    [             5:0] rd_outstanding;
  wire    [             5:0] wr_outstanding;
  wire                       wr_fence;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       rd_idle;
  wire                       wr_idle;
  wire                       rd_ld_done;
  wire                       wr_st_done;
  wire                       rd_ld_valid;
  wire                       rd_ld_ready;
  wire                       wr_st_valid;
  wire                       wr_st_ready;

  wire    [   NUM_SLOTS-1:0] slot_pending;
  wire    [NUM_SLOTS*CW-1:0] slot_code;
  wire    [NUM_SLOTS*AW-1:0] slot_addr;
  reg     [   NUM_SLOTS-1:0] slot_ack;
  // bits 7, 4 and 3 observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [          CW-1:0] pick_code;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [          AW-1:0] pick_addr;
  wire                       ev_queue_ready;
  wire                       ev_queue_valid;
  wire    [        EV_W-1:0] ev_queue_data;
  // outputs kept for other users of the shared blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             2:0] ev_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                    slot;

  // time base for the response time-outs
  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= 32'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
    end
  end

  smn_dma_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .engine_rst_n    (engine_rst_n),
      .now             (now_reg),
      .cfg_axi_timeout (cfg_axi_timeout),
      .abort           (abort),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .dq_req_valid    (dq_req_valid),
      .dq_req_ready    (dq_req_ready),
      .dq_req_addr     (dq_req_addr),
      .dq_req_beats    (dq_req_beats),
      .dq_rsp_valid    (dq_rsp_valid),
      .dq_rsp_data     (dq_rsp_data),
      .dq_rsp_last     (dq_rsp_last),
      .dq_rsp_err      (dq_rsp_err),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_addr     (pf_req_addr),
      .pf_req_beats    (pf_req_beats),
      .pf_rsp_valid    (pf_rsp_valid),
      .pf_rsp_data     (pf_rsp_data),
      .pf_rsp_last     (pf_rsp_last),
      .pf_rsp_err      (pf_rsp_err),
      .ld_valid        (rd_ld_valid),
      .ld_ready        (rd_ld_ready),
      .ld_mem_addr     (ld_mem_addr),
      .ld_spad_addr    (ld_spad_addr),
      .ld_row_bytes    (ld_row_bytes),
      .ld_rows         (ld_rows),
      .ld_mem_stride   (ld_mem_stride),
      .ld_spad_stride  (ld_spad_stride),
      .ld_done         (rd_ld_done),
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
      .spw_req_valid   (spw_req_valid),
      .spw_req_ready   (spw_req_ready),
      .spw_req_addr    (spw_req_addr),
      .spw_req_wdata   (spw_req_wdata),
      .spw_wack        (spw_wack),
      .ev_pending      (rd_ev_pending),
      .ev_codes        (rd_ev_codes),
      .ev_addrs        (rd_ev_addrs),
      .ev_ack          (slot_ack[2:0]),
      .orphan_ids      (rd_orphans),
      .outstanding     (rd_outstanding),
      .idle            (rd_idle)
  );

  smn_dma_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_rst_n   (engine_rst_n),
      .now            (now_reg),
      .cfg_axi_timeout(cfg_axi_timeout),
      .abort          (abort),
      .write_gate_open(write_gate_open),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .st_valid       (wr_st_valid),
      .st_ready       (wr_st_ready),
      .st_mem_addr    (st_mem_addr),
      .st_spad_addr   (st_spad_addr),
      .st_row_bytes   (st_row_bytes),
      .st_rows        (st_rows),
      .st_mem_stride  (st_mem_stride),
      .st_spad_stride (st_spad_stride),
      .st_read_done   (st_read_done),
      .st_done        (wr_st_done),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec_addr       (rec_addr),
      .rec_data       (rec_data),
      .rec_done       (rec_done),
      .rec_err        (rec_err),
      .rec_timeout    (rec_timeout),
      .spr_req_valid  (spr_req_valid),
      .spr_req_ready  (spr_req_ready),
      .spr_req_addr   (spr_req_addr),
      .spr_rsp_valid  (spr_rsp_valid),
      .spr_rsp_data   (spr_rsp_data),
      .spr_rsp_poison (spr_rsp_poison),
      .ev_pending     (wr_ev_pending),
      .ev_codes       (wr_ev_codes),
      .ev_addrs       (wr_ev_addrs),
      .ev_ack         (slot_ack[4:3]),
      .orphan_ids     (wr_orphans),
      .outstanding    (wr_outstanding),
      .fence          (wr_fence),
      .idle           (wr_idle)
  );

  // fixed bus attributes
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wstrb = {`SMN_AXI_SW{1'b1}};
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;

  // event slots, lowest index first, into a queue the error manager empties
  assign slot_pending = {wr_ev_pending, rd_ev_pending};
  assign slot_code = {wr_ev_codes, rd_ev_codes};
  assign slot_addr = {wr_ev_addrs, rd_ev_addrs};

  always @(*) begin
    slot_ack  = {NUM_SLOTS{1'b0}};
    pick_code = `SMN_EV_NONE;
    pick_addr = {AW{1'b0}};
    for (slot = NUM_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (slot_pending[slot] && ev_queue_ready) begin
        slot_ack = {NUM_SLOTS{1'b0}};
        slot_ack[slot] = 1'b1;
        pick_code = slot_code[slot*CW+:CW];
        pick_addr = slot_addr[slot*AW+:AW];
      end
    end
  end

  smn_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_ev_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (slot_ack != {NUM_SLOTS{1'b0}}),
      .in_ready (ev_queue_ready),
      .in_data  ({pick_code[6:5], pick_code[2:0], pick_addr}),
      .out_valid(ev_queue_valid),
      .out_ready(ev_ready),
      .out_data (ev_queue_data),
      .count    (ev_queue_count)
  );

  // a done waits while an event is pending, so the fault of a failed transfer
  // reaches the error manager before END can complete on that done
  reg  [OPEN_W-1:0] ld_open_reg;
  reg  [OPEN_W-1:0] st_open_reg;
  reg  [OPEN_W-1:0] ld_held_reg;
  reg  [OPEN_W-1:0] st_held_reg;
  wire              event_hold;
  wire              ld_take;
  wire              st_take;
  wire              ld_release;
  wire              st_release;

  assign event_hold = (slot_pending != {NUM_SLOTS{1'b0}}) || ev_queue_valid;
  assign ld_release = (ld_held_reg != {OPEN_W{1'b0}}) && !event_hold && !abort;
  assign st_release = (st_held_reg != {OPEN_W{1'b0}}) && !event_hold && !abort;

  // commands are taken only while their count of open commands has room, so
  // the held dones cannot overflow however long an event waits
  assign rd_ld_valid = ld_valid && (ld_open_reg != OPEN_MAX);
  assign wr_st_valid = st_valid && (st_open_reg != OPEN_MAX);
  assign ld_ready = rd_ld_ready && (ld_open_reg != OPEN_MAX);
  assign st_ready = wr_st_ready && (st_open_reg != OPEN_MAX);
  assign ld_take = ld_valid && ld_ready;
  assign st_take = st_valid && st_ready;

  always @(posedge clk) begin
    if (!rst_n || !engine_rst_n || abort) begin
      ld_open_reg <= {OPEN_W{1'b0}};
      st_open_reg <= {OPEN_W{1'b0}};
      ld_held_reg <= {OPEN_W{1'b0}};
      st_held_reg <= {OPEN_W{1'b0}};
    end else begin
      ld_open_reg <= ld_open_reg + {{(OPEN_W - 1) {1'b0}}, ld_take} -
          {{(OPEN_W - 1) {1'b0}}, ld_release};
      st_open_reg <= st_open_reg + {{(OPEN_W - 1) {1'b0}}, st_take} -
          {{(OPEN_W - 1) {1'b0}}, st_release};
      ld_held_reg <= ld_held_reg + {{(OPEN_W - 1) {1'b0}}, rd_ld_done} -
          {{(OPEN_W - 1) {1'b0}}, ld_release};
      st_held_reg <= st_held_reg + {{(OPEN_W - 1) {1'b0}}, wr_st_done} -
          {{(OPEN_W - 1) {1'b0}}, st_release};
    end
  end

  assign ld_done = ld_release;
  assign st_done = st_release;

  assign ev_valid = ev_queue_valid;
  assign ev_code = {1'b0, ev_queue_data[AW+3+:2], 2'b00, ev_queue_data[AW+:3]};
  assign ev_unit = `SMN_UNIT_DMA;
  assign ev_addr = ev_queue_data[AW-1:0];

  assign idle = rd_idle && wr_idle && !ev_queue_valid && (ld_held_reg == {OPEN_W{1'b0}}) &&
      (st_held_reg == {OPEN_W{1'b0}});

endmodule
