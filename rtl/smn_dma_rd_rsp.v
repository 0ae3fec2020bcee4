`include "smn_defs.vh"

module smn_dma_rd_rsp (
    input wire        clk,
    input wire        rst_n,
    input wire        engine_rst_n,
    input wire [31:0] now,
    input wire [31:0] cfg_axi_timeout,
    // verilator lint_off SYMRSVDWORD
    input wire        abort,
    // verilator lint_on SYMRSVDWORD

    input wire                    issue,
    input wire [`SMN_AXI_IDW-1:0] issue_id,
    input wire [ `SMN_AXI_AW-1:0] issue_addr,
    input wire [`SMN_SPAD_AW+5:0] issue_info,
    input wire                    issue_cancel,

    input  wire [`SMN_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `SMN_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,

    output wire                   dq_rsp_valid,
    output wire [`SMN_AXI_DW-1:0] dq_rsp_data,
    output wire                   dq_rsp_last,
    output wire                   dq_rsp_err,
    output wire                   pf_rsp_valid,
    output wire [`SMN_AXI_DW-1:0] pf_rsp_data,
    output wire                   pf_rsp_last,
    output wire                   pf_rsp_err,

    output wire [ `SMN_AXI_DW-1:0] beat_data,
    output wire                    beat_bad,
    output wire                    ld_beat_valid,
    input  wire                    ld_beat_ready,
    output wire                    ld_beat_last,
    output wire [`SMN_SPAD_AW-1:0] ld_beat_addr,
    output wire                    wt_beat_valid,
    input  wire                    wt_beat_ready,

    output wire       burst_end,
    output wire [3:0] fetch_count,
    output wire [5:0] load_count,
    output wire [5:0] weight_count,
    output wire [2:0] orphans,

    output wire [              1:0] ev_pending,
    output wire [2*`SMN_CODE_W-1:0] ev_codes,
    output wire [2*`SMN_AXI_AW-1:0] ev_addrs,
    input  wire [              1:0] ev_ack,

    output wire busy
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam DW = `SMN_AXI_DW;
  localparam IDW = `SMN_AXI_IDW;

  // read queues: fetch, activation load, weight
  localparam Q_FETCH = 0;
  localparam Q_LOAD = 1;
  localparam Q_WEIGHT = 2;
  localparam FETCH_DEPTH = 8;
  localparam LOAD_DEPTH = 32;
  localparam WEIGHT_DEPTH = 32;
  localparam FETCH_INFO_W = 5;
  localparam LOAD_INFO_W = 4 + SAW + 1;
  localparam WEIGHT_INFO_W = 4;
  localparam AR_INFO_W = 1 + 1 + SAW + 4;

  // event slots
  localparam EV_ERR = 0;
  localparam EV_TMO = 1;

  wire                     eng_rst_n;

  // queues
  wire [              2:0] q_push;
  wire [              2:0] q_live;
  wire [              2:0] q_orphans;
  wire [              2:0] q_head_valid;
  wire [              2:0] q_head_drop;
  wire [              2:0] q_head_orphan;
  wire [              2:0] q_pop;
  wire [              2:0] q_tmo_valid;
  wire [              2:0] q_tmo_take;
  wire [              2:0] q_tmo_head;
  wire [         3*AW-1:0] q_head_addr;
  wire [         3*AW-1:0] q_tmo_addr;
  wire                     r_fifo_ready;

  // outputs kept for other users of the shared blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  LOAD_INFO_W-1:0] unused_load_tmo_info;
  wire [WEIGHT_INFO_W-1:0] unused_weight_tmo_info;
  wire [              1:0] unused_r_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ FETCH_INFO_W-1:0] fetch_head_info;
  wire [ FETCH_INFO_W-1:0] fetch_tmo_info;
  wire [  LOAD_INFO_W-1:0] load_head_info;
  wire [WEIGHT_INFO_W-1:0] weight_head_info;

  // read data
  wire                     r_valid;
  wire                     r_pop;
  wire [     IDW+DW+2-1:0] r_data;
  wire [          IDW-1:0] r_id;
  wire [           DW-1:0] r_beat;
  wire [              1:0] r_resp;
  wire                     r_known;
  wire [              1:0] r_queue;
  reg  [              3:0] r_beats;
  reg                      r_head_drop;
  reg                      r_head_orphan;
  reg  [           AW-1:0] r_head_addr;
  reg  [              3:0] rx_count_reg           [0:2];
  reg  [              2:0] rx_error_reg;
  reg  [              3:0] r_rx;
  reg                      r_seen;
  wire                     r_last_beat;
  wire                     r_error;
  wire                     r_bad;
  wire                     r_event;
  wire                     r_stall;

  // fetch responses
  reg                      dq_valid_reg;
  reg                      pf_valid_reg;
  reg  [           DW-1:0] fetch_data_reg;
  reg                      fetch_last_reg;
  reg                      fetch_err_reg;
  reg                      fill_active_reg;
  reg                      fill_port_reg;
  reg  [              3:0] fill_left_reg;
  wire                     fetch_beat;
  wire                     fetch_port;
  wire [              3:0] fill_beats;

  // events
  reg                      err_valid_reg;
  reg                      err_decerr_reg;
  reg  [           AW-1:0] err_addr_reg;
  reg                      tmo_valid_reg;
  reg  [           AW-1:0] tmo_addr_reg;
  wire                     tmo_free;
  wire [              2:0] tmo_allow;

  assign eng_rst_n = rst_n && engine_rst_n;

  // outstanding transactions per identifier
  assign q_push[Q_FETCH] = issue && (issue_id == `SMN_ID_FETCH);
  assign q_push[Q_LOAD] = issue && (issue_id == `SMN_ID_ACT_LOAD);
  assign q_push[Q_WEIGHT] = issue && (issue_id == `SMN_ID_WEIGHT);

  smn_dma_track #(
      .DEPTH (FETCH_DEPTH),
      .INFO_W(FETCH_INFO_W)
  ) u_fetch_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_rst_n(engine_rst_n),
      .abort_mark  (1'b0),
      .now         (now),
      .cfg_timeout (cfg_axi_timeout),
      .push        (q_push[Q_FETCH]),
      .push_addr   (issue_addr),
      .push_info   ({issue_info[AR_INFO_W-1], issue_info[3:0]}),
      .push_orphan (issue_cancel),
      .count       (fetch_count),
      .live        (q_live[Q_FETCH]),
      .orphans     (q_orphans[Q_FETCH]),
      .head_valid  (q_head_valid[Q_FETCH]),
      .head_addr   (q_head_addr[Q_FETCH*AW+:AW]),
      .head_info   (fetch_head_info),
      .head_drop   (q_head_drop[Q_FETCH]),
      .head_orphan (q_head_orphan[Q_FETCH]),
      .pop         (q_pop[Q_FETCH]),
      .tmo_valid   (q_tmo_valid[Q_FETCH]),
      .tmo_addr    (q_tmo_addr[Q_FETCH*AW+:AW]),
      .tmo_info    (fetch_tmo_info),
      .tmo_head    (q_tmo_head[Q_FETCH]),
      .tmo_take    (q_tmo_take[Q_FETCH])
  );

  smn_dma_track #(
      .DEPTH (LOAD_DEPTH),
      .INFO_W(LOAD_INFO_W)
  ) u_load_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_rst_n(engine_rst_n),
      .abort_mark  (abort),
      .now         (now),
      .cfg_timeout (cfg_axi_timeout),
      .push        (q_push[Q_LOAD]),
      .push_addr   (issue_addr),
      .push_info   (issue_info[LOAD_INFO_W-1:0]),
      .push_orphan (issue_cancel),
      .count       (load_count),
      .live        (q_live[Q_LOAD]),
      .orphans     (q_orphans[Q_LOAD]),
      .head_valid  (q_head_valid[Q_LOAD]),
      .head_addr   (q_head_addr[Q_LOAD*AW+:AW]),
      .head_info   (load_head_info),
      .head_drop   (q_head_drop[Q_LOAD]),
      .head_orphan (q_head_orphan[Q_LOAD]),
      .pop         (q_pop[Q_LOAD]),
      .tmo_valid   (q_tmo_valid[Q_LOAD]),
      .tmo_addr    (q_tmo_addr[Q_LOAD*AW+:AW]),
      .tmo_info    (unused_load_tmo_info),
      .tmo_head    (q_tmo_head[Q_LOAD]),
      .tmo_take    (q_tmo_take[Q_LOAD])
  );

  smn_dma_track #(
      .DEPTH (WEIGHT_DEPTH),
      .INFO_W(WEIGHT_INFO_W)
  ) u_weight_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_rst_n(engine_rst_n),
      .abort_mark  (abort),
      .now         (now),
      .cfg_timeout (cfg_axi_timeout),
      .push        (q_push[Q_WEIGHT]),
      .push_addr   (issue_addr),
      .push_info   (issue_info[3:0]),
      .push_orphan (issue_cancel),
      .count       (weight_count),
      .live        (q_live[Q_WEIGHT]),
      .orphans     (q_orphans[Q_WEIGHT]),
      .head_valid  (q_head_valid[Q_WEIGHT]),
      .head_addr   (q_head_addr[Q_WEIGHT*AW+:AW]),
      .head_info   (weight_head_info),
      .head_drop   (q_head_drop[Q_WEIGHT]),
      .head_orphan (q_head_orphan[Q_WEIGHT]),
      .pop         (q_pop[Q_WEIGHT]),
      .tmo_valid   (q_tmo_valid[Q_WEIGHT]),
      .tmo_addr    (q_tmo_addr[Q_WEIGHT*AW+:AW]),
      .tmo_info    (unused_weight_tmo_info),
      .tmo_head    (q_tmo_head[Q_WEIGHT]),
      .tmo_take    (q_tmo_take[Q_WEIGHT])
  );

  // a two-entry queue keeps rready a register output
  smn_fifo #(
      .WIDTH(IDW + DW + 2),
      .DEPTH(2)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (m_axi_rvalid && m_axi_rready),
      .in_ready (r_fifo_ready),
      .in_data  ({m_axi_rid, m_axi_rresp, m_axi_rdata}),
      .out_valid(r_valid),
      .out_ready(r_pop),
      .out_data (r_data),
      .count    (unused_r_count)
  );

  assign m_axi_rready = r_fifo_ready && rst_n;

  assign r_id = r_data[DW+2+:IDW];
  assign r_resp = r_data[DW+:2];
  assign r_beat = r_data[DW-1:0];
  assign r_queue = (r_id == `SMN_ID_ACT_LOAD) ? Q_LOAD[1:0] :
      (r_id == `SMN_ID_WEIGHT) ? Q_WEIGHT[1:0] : Q_FETCH[1:0];
  assign r_known = ((r_id == `SMN_ID_FETCH) && q_head_valid[Q_FETCH]) ||
      ((r_id == `SMN_ID_ACT_LOAD) && q_head_valid[Q_LOAD]) ||
      ((r_id == `SMN_ID_WEIGHT) && q_head_valid[Q_WEIGHT]);

  always @(*) begin
    r_beats = fetch_head_info[3:0];
    r_rx = rx_count_reg[Q_FETCH];
    r_seen = rx_error_reg[Q_FETCH];
    r_head_drop = q_head_drop[Q_FETCH];
    r_head_orphan = q_head_orphan[Q_FETCH];
    r_head_addr = q_head_addr[Q_FETCH*AW+:AW];
    if (r_queue == Q_LOAD[1:0]) begin
      r_beats = load_head_info[3:0];
      r_rx = rx_count_reg[Q_LOAD];
      r_seen = rx_error_reg[Q_LOAD];
      r_head_drop = q_head_drop[Q_LOAD];
      r_head_orphan = q_head_orphan[Q_LOAD];
      r_head_addr = q_head_addr[Q_LOAD*AW+:AW];
    end else if (r_queue == Q_WEIGHT[1:0]) begin
      r_beats = weight_head_info;
      r_rx = rx_count_reg[Q_WEIGHT];
      r_seen = rx_error_reg[Q_WEIGHT];
      r_head_drop = q_head_drop[Q_WEIGHT];
      r_head_orphan = q_head_orphan[Q_WEIGHT];
      r_head_addr = q_head_addr[Q_WEIGHT*AW+:AW];
    end
  end

  assign r_last_beat = (r_rx + 4'd1 == r_beats);
  assign r_error = r_resp[1];
  assign r_bad = r_error || r_seen;
  assign r_event = r_known && r_error && !r_seen && !r_head_orphan;

  // the data of an orphan or of a dropped transaction is taken and thrown away
  assign r_stall = (r_event && err_valid_reg) ||
      (r_known && (r_queue == Q_LOAD[1:0]) && !r_head_drop && !ld_beat_ready) ||
      (r_known && (r_queue == Q_WEIGHT[1:0]) && !r_head_drop && !wt_beat_ready);
  assign r_pop = r_valid && !r_stall;

  assign q_pop[Q_FETCH] = r_pop && r_known && (r_queue == Q_FETCH[1:0]) && r_last_beat;
  assign q_pop[Q_LOAD] = r_pop && r_known && (r_queue == Q_LOAD[1:0]) && r_last_beat;
  assign q_pop[Q_WEIGHT] = r_pop && r_known && (r_queue == Q_WEIGHT[1:0]) && r_last_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_count_reg[0] <= 4'd0;
      rx_count_reg[1] <= 4'd0;
      rx_count_reg[2] <= 4'd0;
      rx_error_reg <= 3'd0;
    end else if (r_pop && r_known) begin
      rx_count_reg[r_queue] <= r_last_beat ? 4'd0 : r_rx + 4'd1;
      rx_error_reg[r_queue] <= !r_last_beat && r_bad;
    end
  end

  // read error event, once per burst
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else if (r_pop && r_event) begin
      err_valid_reg <= 1'b1;
    end else if (ev_ack[EV_ERR]) begin
      err_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_pop && r_event) begin
      err_decerr_reg <= r_resp[0];
      err_addr_reg   <= r_head_addr;
    end
  end

  // a timed-out fetch is completed with error beats
  assign fetch_beat = r_pop && r_known && (r_queue == Q_FETCH[1:0]) && !r_head_orphan;
  assign fetch_port = fetch_head_info[4];
  assign fill_beats = q_tmo_head[Q_FETCH] ? fetch_tmo_info[3:0] - rx_count_reg[Q_FETCH] :
      fetch_tmo_info[3:0];

  always @(posedge clk) begin
    if (!eng_rst_n) begin
      dq_valid_reg <= 1'b0;
      pf_valid_reg <= 1'b0;
      fill_active_reg <= 1'b0;
      fill_left_reg <= 4'd0;
    end else begin
      dq_valid_reg <= fill_active_reg ? !fill_port_reg : (fetch_beat && !fetch_port);
      pf_valid_reg <= fill_active_reg ? fill_port_reg : (fetch_beat && fetch_port);
      if (q_tmo_take[Q_FETCH]) begin
        fill_active_reg <= 1'b1;
        fill_left_reg   <= fill_beats;
      end else if (fill_active_reg) begin
        fill_left_reg <= fill_left_reg - 4'd1;
        if (fill_left_reg == 4'd1) begin
          fill_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (q_tmo_take[Q_FETCH]) begin
      fill_port_reg <= fetch_tmo_info[4];
    end
    if (fill_active_reg) begin
      fetch_data_reg <= {DW{1'b0}};
      fetch_last_reg <= (fill_left_reg == 4'd1);
      fetch_err_reg  <= 1'b1;
    end else begin
      fetch_data_reg <= r_beat;
      fetch_last_reg <= r_last_beat;
      fetch_err_reg  <= r_error;
    end
  end

  assign dq_rsp_valid = dq_valid_reg;
  assign dq_rsp_data = fetch_data_reg;
  assign dq_rsp_last = fetch_last_reg;
  assign dq_rsp_err = fetch_err_reg;
  assign pf_rsp_valid = pf_valid_reg;
  assign pf_rsp_data = fetch_data_reg;
  assign pf_rsp_last = fetch_last_reg;
  assign pf_rsp_err = fetch_err_reg;

  // response time-out, one transaction at a time
  assign tmo_free = !tmo_valid_reg;
  assign tmo_allow[Q_FETCH] = tmo_free && !fill_active_reg &&
      !(r_pop && r_known && (r_queue == Q_FETCH[1:0]));
  assign tmo_allow[Q_LOAD] = tmo_free && !q_tmo_valid[Q_FETCH];
  assign tmo_allow[Q_WEIGHT] = tmo_free && !q_tmo_valid[Q_FETCH] && !q_tmo_valid[Q_LOAD];
  assign q_tmo_take = q_tmo_valid & tmo_allow;

  always @(posedge clk) begin
    if (!rst_n) begin
      tmo_valid_reg <= 1'b0;
    end else if (q_tmo_take != 3'd0) begin
      tmo_valid_reg <= 1'b1;
    end else if (ev_ack[EV_TMO]) begin
      tmo_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (q_tmo_take[Q_FETCH]) begin
      tmo_addr_reg <= q_tmo_addr[Q_FETCH*AW+:AW];
    end else if (q_tmo_take[Q_LOAD]) begin
      tmo_addr_reg <= q_tmo_addr[Q_LOAD*AW+:AW];
    end else if (q_tmo_take[Q_WEIGHT]) begin
      tmo_addr_reg <= q_tmo_addr[Q_WEIGHT*AW+:AW];
    end
  end

  assign ev_pending = {tmo_valid_reg, err_valid_reg};
  assign ev_codes = {`SMN_EV_AXI_TIMEOUT, err_decerr_reg ? `SMN_EV_RD_DECERR : `SMN_EV_RD_SLVERR};
  assign ev_addrs = {tmo_addr_reg, err_addr_reg};

  // activation load beats
  assign ld_beat_valid = r_pop && r_known && (r_queue == Q_LOAD[1:0]) && !r_head_drop;
  assign ld_beat_last = load_head_info[4+SAW] && r_last_beat;
  assign ld_beat_addr = load_head_info[4+:SAW] + {{(SAW - 9) {1'b0}}, r_rx, 5'd0};

  assign wt_beat_valid = r_valid && r_known && (r_queue == Q_WEIGHT[1:0]) && !r_head_drop &&
      !(r_event && err_valid_reg);

  assign beat_data = r_beat;
  assign beat_bad = r_bad;
  assign burst_end = r_pop && r_known && r_last_beat;
  assign orphans = q_orphans;

  assign busy = (q_live != 3'd0) || fill_active_reg || dq_valid_reg || pf_valid_reg ||
      err_valid_reg || tmo_valid_reg;

endmodule
