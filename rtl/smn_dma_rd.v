`include "smn_defs.vh"

module smn_dma_rd (
    input wire        clk,
    input wire        rst_n,
    input wire        engine_rst_n,
    input wire [31:0] now,
    input wire [31:0] cfg_axi_timeout,
    // verilator lint_off SYMRSVDWORD
    input wire        abort,
    // verilator lint_on SYMRSVDWORD

    output wire [`SMN_AXI_IDW-1:0] m_axi_arid,
    output wire [ `SMN_AXI_AW-1:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    input  wire [`SMN_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `SMN_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    // burst ends are counted from the address length
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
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

    output wire                    spw_req_valid,
    input  wire                    spw_req_ready,
    output wire [`SMN_SPAD_AW-1:0] spw_req_addr,
    output wire [ `SMN_AXI_DW-1:0] spw_req_wdata,
    input  wire                    spw_wack,

    output wire [              2:0] ev_pending,
    output wire [3*`SMN_CODE_W-1:0] ev_codes,
    output wire [3*`SMN_AXI_AW-1:0] ev_addrs,
    input  wire [              2:0] ev_ack,

    output wire [2:0] orphan_ids,
    output wire [5:0] outstanding,
    output wire       idle
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam DW = `SMN_AXI_DW;
  localparam IDW = `SMN_AXI_IDW;
  localparam CW = `SMN_CODE_W;
  localparam [5:0] MAX_OUT = `SMN_MAX_OUTSTANDING;


  // read queues: fetch, activation load, weight
  localparam Q_FETCH = 0;
  localparam Q_LOAD = 1;
  localparam Q_WEIGHT = 2;
  localparam FETCH_DEPTH = 8;
  localparam LOAD_DEPTH = 32;
  localparam WEIGHT_DEPTH = 32;
  // the read IDs leave the top bit clear, so it is not registered
  localparam AR_ID_W = 2;
  localparam AR_INFO_W = 1 + 1 + SAW + 4;
  localparam LD_CMD_W = AW + SAW + 16 + 16 + 32 + SAW;
  localparam LD_CMD_DEPTH = 4;
  localparam LD_BUF_W = 2 + SAW + DW;

  // load ends waiting for the acknowledgement of their last scratchpad write
  localparam ACK_W = 5;
  localparam END_DEPTH = 8;
  localparam [ACK_W-1:0] WRITE_LIMIT = 5'd15;

  // event slots
  localparam EV_CRC = 2;


  // sources
  localparam SRC_DQ = 0;
  localparam SRC_PF = 1;
  localparam SRC_LD = 2;
  localparam SRC_WT = 3;

  wire                 eng_rst_n;

  // load commands
  wire                 ld_cmdq_ready;
  wire                 ld_cmd_valid;
  wire                 ld_cmd_take;
  wire [ LD_CMD_W-1:0] ld_cmd_data;
  wire [       AW-1:0] ld_cmd_mem_addr;
  wire [      SAW-1:0] ld_cmd_spad_addr;
  wire [         15:0] ld_cmd_row_bytes;
  wire [         15:0] ld_cmd_rows;
  wire [         31:0] ld_cmd_mem_stride;
  wire [      SAW-1:0] ld_cmd_spad_stride;

  // burst sources
  wire                 ld_burst_valid;
  wire                 ld_burst_ready;
  wire [       AW-1:0] ld_burst_addr;
  wire [      SAW-1:0] ld_burst_spad;
  wire [          3:0] ld_burst_beats;
  wire                 ld_burst_last;
  wire                 ld_busy;
  wire                 wt_burst_valid;
  wire                 wt_burst_ready;
  wire [       AW-1:0] wt_burst_addr;
  wire [          3:0] wt_burst_beats;
  wire                 wt_busy;

  // address channel
  reg                  ar_valid_reg;
  reg  [  AR_ID_W-1:0] ar_id_reg;
  wire [      IDW-1:0] ar_id;
  reg  [       AW-1:0] ar_addr_reg;
  reg  [AR_INFO_W-1:0] ar_info_reg;
  reg                  ar_cancel_reg;
  reg  [          1:0] ar_last_grant_reg;
  reg  [          5:0] total_reg;

  wire                 ar_handshake;
  wire                 ar_load;
  wire                 ar_room;
  wire [          3:0] request;
  wire [          3:0] grant;
  reg  [          1:0] shared_pick;
  wire [          1:0] pick;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      IDW-1:0] pick_id;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       AW-1:0] pick_addr;
  reg  [AR_INFO_W-1:0] pick_info;
  wire [          2:0] queue_room;


  // read responses
  wire [          3:0] fetch_count;
  wire [          5:0] load_count;
  wire [          5:0] weight_count;
  wire [          2:0] q_orphans;
  wire                 ld_gen_ready;
  wire                 burst_end;
  wire [       DW-1:0] rsp_beat;
  wire                 rsp_bad;
  wire                 rsp_busy;
  wire [          1:0] rsp_ev_pending;
  wire [     2*CW-1:0] rsp_ev_codes;
  wire [     2*AW-1:0] rsp_ev_addrs;

  // outputs kept for other users of the shared blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          2:0] unused_ld_buf_count;
  wire [          2:0] unused_ld_cmd_count;
  wire [          3:0] unused_end_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // activation load buffer
  wire                 ld_buf_in_valid;
  wire                 ld_buf_in_ready;
  wire                 ld_buf_in_last;
  wire [      SAW-1:0] ld_buf_in_addr;
  wire                 ld_buf_valid;
  wire                 ld_buf_pop;
  wire [ LD_BUF_W-1:0] ld_buf_data;
  wire                 ld_buf_we;
  wire                 ld_buf_last;
  wire [      SAW-1:0] ld_buf_addr;
  wire                 ld_buf_param;
  wire                 ld_hold;
  reg  [          1:0] param_word_reg;

  // weight path
  wire                 wt_beat_valid;
  wire                 wt_beat_ready;
  wire                 wt_wr_valid;
  wire                 wt_wr_ready;
  wire [      SAW-1:0] wt_wr_addr;
  wire [       DW-1:0] wt_wr_data;
  wire                 wt_ev_valid;
  wire [       CW-1:0] wt_ev_code;
  wire [       AW-1:0] wt_ev_addr;
  wire                 wt_path_busy;

  // scratchpad write arbitration
  reg                  spw_lock_reg;
  reg                  spw_owner_reg;
  reg                  spw_last_reg;
  wire                 ld_wants;
  wire                 spw_owner;
  wire                 spw_handshake;
  wire                 spw_accept;
  wire                 write_room;

  // write acknowledgements
  reg  [    ACK_W-1:0] write_count_reg;
  reg  [    ACK_W-1:0] ack_count_reg;
  wire                 end_push;
  wire                 end_ready;
  wire                 end_valid;
  wire [    ACK_W-1:0] end_target;
  wire [    ACK_W-1:0] end_lead;
  wire                 end_reached;
  wire [    ACK_W-1:0] write_count_next;

  assign eng_rst_n = rst_n && engine_rst_n;

  // load command queue
  smn_fifo #(
      .WIDTH(LD_CMD_W),
      .DEPTH(LD_CMD_DEPTH)
  ) u_ld_cmdq (
      .clk(clk),
      .rst_n(eng_rst_n),
      .flush(abort),
      .in_valid(ld_valid && ld_ready),
      .in_ready(ld_cmdq_ready),
      .in_data({ld_mem_addr, ld_spad_addr, ld_row_bytes, ld_rows, ld_mem_stride, ld_spad_stride}),
      .out_valid(ld_cmd_valid),
      .out_ready(ld_cmd_take),
      .out_data(ld_cmd_data),
      .count(unused_ld_cmd_count)
  );

  assign {ld_cmd_mem_addr, ld_cmd_spad_addr, ld_cmd_row_bytes, ld_cmd_rows, ld_cmd_mem_stride,
      ld_cmd_spad_stride} = ld_cmd_data;
  assign ld_ready = ld_cmdq_ready && eng_rst_n && !abort;
  assign ld_cmd_take = ld_cmd_valid && ld_gen_ready && !abort;

  // burst generators
  smn_dma_burst #(
      .ROW_W(16),
      .CHAIN(1)
  ) u_ld_burst (
      .clk            (clk),
      .rst_n          (eng_rst_n),
      .flush          (abort),
      .cmd_valid      (ld_cmd_valid && !abort),
      .cmd_ready      (ld_gen_ready),
      .cmd_mem_addr   (ld_cmd_mem_addr),
      .cmd_spad_addr  (ld_cmd_spad_addr),
      .cmd_row_bytes  (ld_cmd_row_bytes),
      .cmd_rows       (ld_cmd_rows),
      .cmd_mem_stride (ld_cmd_mem_stride),
      .cmd_spad_stride(ld_cmd_spad_stride),
      .burst_valid    (ld_burst_valid),
      .burst_ready    (ld_burst_ready),
      .burst_mem_addr (ld_burst_addr),
      .burst_spad_addr(ld_burst_spad),
      .burst_beats    (ld_burst_beats),
      .burst_last     (ld_burst_last),
      .busy           (ld_busy)
  );

  smn_dma_weight #(
      .COUNT_W(ACK_W)
  ) u_weight (
      .clk              (clk),
      .rst_n            (eng_rst_n),
      .abort            (abort),
      .cmd_valid        (wt_valid),
      .cmd_ready        (wt_ready),
      .cmd_mem_addr     (wt_mem_addr),
      .cmd_spad_addr    (wt_spad_addr),
      .cmd_payload_bytes(wt_payload_bytes),
      .cmd_blocks       (wt_blocks),
      .cmd_tag          (wt_tag),
      .cmd_first_block  (wt_first_block),
      .burst_valid      (wt_burst_valid),
      .burst_ready      (wt_burst_ready),
      .burst_mem_addr   (wt_burst_addr),
      .burst_beats      (wt_burst_beats),
      .beat_valid       (wt_beat_valid),
      .beat_ready       (wt_beat_ready),
      .beat_data        (rsp_beat),
      .beat_bad         (rsp_bad),
      .wr_valid         (wt_wr_valid),
      .wr_ready         (wt_wr_ready),
      .wr_addr          (wt_wr_addr),
      .wr_data          (wt_wr_data),
      .write_count      (write_count_next),
      .ack_count        (ack_count_reg),
      .block_ok         (wt_block_ok),
      .done             (wt_done),
      .ev_valid         (wt_ev_valid),
      .ev_code          (wt_ev_code),
      .ev_addr          (wt_ev_addr),
      .ev_ack           (ev_ack[EV_CRC]),
      .busy             (wt_path_busy)
  );

  assign wt_busy = wt_path_busy;

  // address arbitration
  assign queue_room[Q_FETCH] = ({1'b0, fetch_count} +
      {4'd0, ar_valid_reg && (ar_id == `SMN_ID_FETCH)}) < FETCH_DEPTH;
  assign queue_room[Q_LOAD] = (load_count +
      {5'd0, ar_valid_reg && (ar_id == `SMN_ID_ACT_LOAD)}) < LOAD_DEPTH;
  assign queue_room[Q_WEIGHT] = (weight_count +
      {5'd0, ar_valid_reg && (ar_id == `SMN_ID_WEIGHT)}) < WEIGHT_DEPTH;

  assign ar_handshake = ar_valid_reg && m_axi_arready;
  assign ar_room = (!ar_valid_reg || m_axi_arready) && (total_reg < MAX_OUT) && eng_rst_n;

  assign request[SRC_DQ] = dq_req_valid && !q_orphans[Q_FETCH] && queue_room[Q_FETCH];
  assign request[SRC_PF] = pf_req_valid && !abort && !q_orphans[Q_FETCH] && queue_room[Q_FETCH];
  assign request[SRC_LD] = ld_burst_valid && !abort && !q_orphans[Q_LOAD] && queue_room[Q_LOAD];
  assign request[SRC_WT] = wt_burst_valid && !abort && !q_orphans[Q_WEIGHT] && queue_room[Q_WEIGHT];

  // fetches and loads take turns, and a weight burst goes only when none of
  // them asks, so a load is never queued behind a long weight prefetch
  always @(*) begin
    case (ar_last_grant_reg)
      2'd0: shared_pick = request[SRC_PF] ? 2'd1 : request[SRC_LD] ? 2'd2 : 2'd0;
      2'd1: shared_pick = request[SRC_LD] ? 2'd2 : request[SRC_DQ] ? 2'd0 : 2'd1;
      default: shared_pick = request[SRC_DQ] ? 2'd0 : request[SRC_PF] ? 2'd1 : 2'd2;
    endcase
  end

  assign pick = (request[SRC_LD:SRC_DQ] != 3'd0) ? shared_pick : 2'd3;
  assign ar_load = ar_room && (request != 4'd0);
  assign grant = ar_load ? (4'd1 << pick) : 4'd0;

  assign dq_req_ready = grant[SRC_DQ];
  assign pf_req_ready = grant[SRC_PF];
  assign ld_burst_ready = grant[SRC_LD];
  assign wt_burst_ready = grant[SRC_WT];

  always @(*) begin
    case (pick)
      2'd0: begin
        pick_id   = `SMN_ID_FETCH;
        pick_addr = dq_req_addr;
        pick_info = {1'b0, 1'b0, {SAW{1'b0}}, dq_req_beats};
      end
      2'd1: begin
        pick_id   = `SMN_ID_FETCH;
        pick_addr = pf_req_addr;
        pick_info = {1'b1, 1'b0, {SAW{1'b0}}, pf_req_beats};
      end
      2'd2: begin
        pick_id   = `SMN_ID_ACT_LOAD;
        pick_addr = ld_burst_addr;
        pick_info = {1'b0, ld_burst_last, ld_burst_spad, ld_burst_beats};
      end
      default: begin
        pick_id   = `SMN_ID_WEIGHT;
        pick_addr = wt_burst_addr;
        pick_info = {1'b0, 1'b0, {SAW{1'b0}}, wt_burst_beats};
      end
    endcase
  end

  // the address register is kept through an engine reset because a valid
  // address must stay up until it is taken, and its transaction is orphaned
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_cancel_reg <= 1'b0;
      ar_last_grant_reg <= 2'd2;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
      ar_cancel_reg <= 1'b0;
      ar_last_grant_reg <= (pick == 2'd3) ? ar_last_grant_reg : pick;
    end else begin
      if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      if (!engine_rst_n) begin
        ar_cancel_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= pick_id[AR_ID_W-1:0];
      ar_addr_reg <= pick_addr;
      ar_info_reg <= pick_info;
    end
  end

  assign m_axi_arvalid = ar_valid_reg && rst_n;
  assign ar_id = {{(IDW - AR_ID_W) {1'b0}}, ar_id_reg};
  assign m_axi_arid = ar_id;
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = {4'd0, ar_info_reg[3:0] - 4'd1};

  // outstanding reads, address register included
  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg <= 6'd0;
    end else begin
      total_reg <= total_reg + {5'd0, ar_load} - {5'd0, burst_end};
    end
  end

  assign outstanding = total_reg;


  smn_dma_rd_rsp u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_rst_n   (engine_rst_n),
      .now            (now),
      .cfg_axi_timeout(cfg_axi_timeout),
      .abort          (abort),
      .issue          (ar_handshake),
      .issue_id       (ar_id),
      .issue_addr     (ar_addr_reg),
      .issue_info     (ar_info_reg),
      .issue_cancel   (ar_cancel_reg),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .dq_rsp_valid   (dq_rsp_valid),
      .dq_rsp_data    (dq_rsp_data),
      .dq_rsp_last    (dq_rsp_last),
      .dq_rsp_err     (dq_rsp_err),
      .pf_rsp_valid   (pf_rsp_valid),
      .pf_rsp_data    (pf_rsp_data),
      .pf_rsp_last    (pf_rsp_last),
      .pf_rsp_err     (pf_rsp_err),
      .beat_data      (rsp_beat),
      .beat_bad       (rsp_bad),
      .ld_beat_valid  (ld_buf_in_valid),
      .ld_beat_ready  (ld_buf_in_ready),
      .ld_beat_last   (ld_buf_in_last),
      .ld_beat_addr   (ld_buf_in_addr),
      .wt_beat_valid  (wt_beat_valid),
      .wt_beat_ready  (wt_beat_ready),
      .burst_end      (burst_end),
      .fetch_count    (fetch_count),
      .load_count     (load_count),
      .weight_count   (weight_count),
      .orphans        (q_orphans),
      .ev_pending     (rsp_ev_pending),
      .ev_codes       (rsp_ev_codes),
      .ev_addrs       (rsp_ev_addrs),
      .ev_ack         (ev_ack[1:0]),
      .busy           (rsp_busy)
  );

  assign orphan_ids = q_orphans;

  assign ev_pending = {wt_ev_valid, rsp_ev_pending};
  assign ev_codes   = {wt_ev_code, rsp_ev_codes};
  assign ev_addrs   = {wt_ev_addr, rsp_ev_addrs};

  // activation load beats
  smn_fifo #(
      .WIDTH(LD_BUF_W),
      .DEPTH(4)
  ) u_ld_buffer (
      .clk      (clk),
      .rst_n    (eng_rst_n),
      .flush    (abort),
      .in_valid (ld_buf_in_valid),
      .in_ready (ld_buf_in_ready),
      .in_data  ({!rsp_bad, ld_buf_in_last, ld_buf_in_addr, rsp_beat}),
      .out_valid(ld_buf_valid),
      .out_ready(ld_buf_pop),
      .out_data (ld_buf_data),
      .count    (unused_ld_buf_count)
  );

  assign ld_buf_we = ld_buf_data[LD_BUF_W-1];
  assign ld_buf_last = ld_buf_data[LD_BUF_W-2];
  assign ld_buf_addr = ld_buf_data[DW+:SAW];
  assign ld_buf_param = ld_buf_addr[`SMN_SPAD_PARAM_BIT];

  // the last beat of a load waits for room among the load ends
  assign ld_hold = ld_buf_last && !end_ready;

  // a parameter-store beat goes as four word requests
  assign ld_wants = ld_buf_valid && ld_buf_we && !ld_hold;
  assign spw_owner = spw_lock_reg ? spw_owner_reg :
      (ld_wants && wt_wr_valid) ? !spw_last_reg : wt_wr_valid;
  assign spw_req_valid = eng_rst_n && write_room && (spw_owner ? wt_wr_valid : ld_wants);
  assign spw_req_addr = spw_owner ? wt_wr_addr :
      ld_buf_addr + {{(SAW - 5) {1'b0}}, param_word_reg, 3'd0};
  assign spw_req_wdata = spw_owner ? wt_wr_data :
      ld_buf_param ? {{(DW - 64) {1'b0}}, ld_buf_data[{1'b0, param_word_reg, 6'd0}+:64]} :
      ld_buf_data[DW-1:0];
  assign spw_accept = spw_req_ready && write_room;
  assign spw_handshake = spw_req_valid && spw_req_ready;
  assign wt_wr_ready = spw_owner && spw_accept;
  assign ld_buf_pop = ld_buf_valid && !ld_hold &&
      (!ld_buf_we || (!spw_owner && spw_accept && (!ld_buf_param || param_word_reg == 2'd3)));

  always @(posedge clk) begin
    if (!eng_rst_n || abort) begin
      spw_lock_reg   <= 1'b0;
      spw_owner_reg  <= 1'b0;
      spw_last_reg   <= 1'b0;
      param_word_reg <= 2'd0;
    end else begin
      spw_lock_reg  <= spw_req_valid && !spw_req_ready;
      spw_owner_reg <= spw_owner;
      if (spw_handshake) begin
        spw_last_reg <= spw_owner;
      end
      if (spw_handshake && !spw_owner && ld_buf_param) begin
        param_word_reg <= param_word_reg + 2'd1;
      end
    end
  end

  // Writes and acknowledgements are counted modulo 32. A load end or a
  // weight block keeps the write count at its last beat and is done once the
  // acknowledgements reach it, also when that beat was not written. Writes
  // stop while 15 wait for their acknowledgements, so an end is never 16
  // ahead or behind.
  assign write_count_next = write_count_reg + {{(ACK_W - 1) {1'b0}}, spw_handshake};
  assign write_room = (write_count_reg - ack_count_reg) != WRITE_LIMIT;

  always @(posedge clk) begin
    if (!eng_rst_n) begin
      write_count_reg <= {ACK_W{1'b0}};
      ack_count_reg   <= {ACK_W{1'b0}};
    end else begin
      write_count_reg <= write_count_next;
      ack_count_reg   <= ack_count_reg + {{(ACK_W - 1) {1'b0}}, spw_wack};
    end
  end

  assign end_push = ld_buf_pop && ld_buf_last && !abort;

  smn_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(END_DEPTH)
  ) u_ld_ends (
      .clk      (clk),
      .rst_n    (eng_rst_n),
      .flush    (abort),
      .in_valid (end_push),
      .in_ready (end_ready),
      .in_data  (write_count_next),
      .out_valid(end_valid),
      .out_ready(end_reached),
      .out_data (end_target),
      .count    (unused_end_count)
  );

  assign end_lead = ack_count_reg - end_target;
  assign end_reached = end_valid && !end_lead[ACK_W-1] && !abort;

  assign ld_done = end_reached;

  assign idle = !ld_cmd_valid && !ld_busy && !wt_busy && !ld_buf_valid && !(ar_valid_reg && !ar_cancel_reg) &&
      !rsp_busy && !end_valid && (write_count_reg == ack_count_reg);

endmodule
