`include "smn_defs.vh"

module smn_dma_wr (
    input wire        clk,
    input wire        rst_n,
    input wire        engine_rst_n,
    input wire [31:0] now,
    input wire [31:0] cfg_axi_timeout,
    // verilator lint_off SYMRSVDWORD
    input wire        abort,
    // verilator lint_on SYMRSVDWORD
    input wire        write_gate_open,

    output wire [`SMN_AXI_IDW-1:0] m_axi_awid,
    output wire [ `SMN_AXI_AW-1:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [ `SMN_AXI_DW-1:0] m_axi_wdata,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [`SMN_AXI_IDW-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,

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

    input  wire                   rec_valid,
    output wire                   rec_ready,
    input  wire [`SMN_AXI_AW-1:0] rec_addr,
    input  wire [`SMN_AXI_DW-1:0] rec_data,
    output wire                   rec_done,
    output wire                   rec_err,
    output wire                   rec_timeout,

    output wire                    spr_req_valid,
    input  wire                    spr_req_ready,
    output wire [`SMN_SPAD_AW-1:0] spr_req_addr,
    input  wire                    spr_rsp_valid,
    input  wire [ `SMN_AXI_DW-1:0] spr_rsp_data,
    input  wire                    spr_rsp_poison,

    output wire [              1:0] ev_pending,
    output wire [2*`SMN_CODE_W-1:0] ev_codes,
    output wire [2*`SMN_AXI_AW-1:0] ev_addrs,
    input  wire [              1:0] ev_ack,

    output wire [1:0] orphan_ids,
    output wire [5:0] outstanding,
    output wire       fence,
    output wire       idle
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam DW = `SMN_AXI_DW;
  localparam IDW = `SMN_AXI_IDW;
  localparam [5:0] MAX_OUT = `SMN_MAX_OUTSTANDING;

  // write buffer of 64 beats, eight full bursts
  localparam RING = 64;
  localparam RING_AW = 6;
  localparam PTR_W = RING_AW + 1;
  localparam PEND_W = AW + 4 + 1;
  localparam STORE_DEPTH = 32;
  localparam RECORD_DEPTH = 2;
  localparam WQ_W = 5;
  localparam ST_CMD_W = AW + SAW + 16 + 16 + 32 + SAW;
  localparam ST_CMD_DEPTH = 4;

  // queues and event slots
  localparam Q_STORE = 0;
  localparam Q_RECORD = 1;
  localparam EV_BRESP = 0;
  localparam EV_TMO = 1;

  wire                eng_rst_n;

  // outputs kept for other users of the shared blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         4:0] unused_pend_count;
  wire                unused_wq_ready;
  wire [         5:0] unused_wq_count;
  wire                unused_store_tmo_info;
  wire                unused_store_tmo_head;
  wire [      AW-1:0] unused_record_head_addr;
  wire                unused_record_head_info;
  wire                unused_record_tmo_info;
  wire                unused_record_tmo_head;
  wire [         2:0] unused_st_cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // store commands
  wire                st_cmdq_ready;
  wire                st_cmd_valid;
  wire                st_cmd_take;
  wire [ST_CMD_W-1:0] st_cmd_data;
  wire [      AW-1:0] st_cmd_mem_addr;
  wire [     SAW-1:0] st_cmd_spad_addr;
  wire [        15:0] st_cmd_row_bytes;
  wire [        15:0] st_cmd_rows;
  wire [        31:0] st_cmd_mem_stride;
  wire [     SAW-1:0] st_cmd_spad_stride;

  // store bursts
  wire                gen_ready;
  wire                gen_valid;
  wire                gen_take;
  wire [      AW-1:0] gen_addr;
  wire [     SAW-1:0] gen_spad;
  wire [         3:0] gen_beats;
  wire                gen_last;
  wire                gen_busy;

  // scratchpad reads
  reg                 reader_active_reg;
  reg  [     SAW-1:0] reader_spad_reg;
  reg  [         3:0] reader_left_reg;
  reg                 reader_last_reg;
  wire                reader_handshake;
  wire                ring_room;

  // reads in flight, matched to their responses in order
  reg  [   PTR_W-1:0] flight_reg;
  reg                 dropping_reg;
  reg  [    RING-1:0] beat_end_reg;
  wire [   PTR_W-1:0] flight_next;

  // issued beats survive an engine reset, gathered ones do not
  reg  [   PTR_W-1:0] send_ptr_reg;
  reg  [   PTR_W-1:0] issue_ptr_reg;
  reg  [   PTR_W-1:0] reserve_ptr_reg;
  reg  [   PTR_W-1:0] return_ptr_reg;
  reg                 poison_valid_reg;
  reg  [   PTR_W-1:0] poison_ptr_reg;
  wire                beat_returns;
  wire [   PTR_W-1:0] gathered;
  wire [   PTR_W-1:0] poison_offset;

  // bursts waiting for their data
  wire                pend_valid;
  wire                pend_in_ready;
  wire [  PEND_W-1:0] pend_data;
  wire                pend_pop;
  wire [      AW-1:0] pend_addr;
  wire [         3:0] pend_beats;
  wire                pend_last;
  wire                pend_complete;
  wire                pend_poisoned;

  // address channel
  reg                 aw_valid_reg;
  reg  [     IDW-1:0] aw_id_reg;
  reg  [      AW-1:0] aw_addr_reg;
  reg  [         3:0] aw_beats_reg;
  reg                 aw_last_reg;
  reg                 aw_cancel_reg;
  reg  [         5:0] total_reg;
  reg                 fence_reg;
  wire                aw_free;
  wire                aw_handshake;
  wire                aw_common;
  wire                rec_take;
  wire                store_issue;
  wire                store_room;
  wire                record_room;
  wire [         5:0] store_count;
  wire [         1:0] record_count;

  // completion record data
  reg                 rec_busy_reg;
  reg  [      DW-1:0] rec_data_reg;

  // write data
  wire                wq_valid;
  wire                wq_pop;
  wire [    WQ_W-1:0] wq_data;
  wire                wq_rec;
  wire [         3:0] wq_beats;
  reg  [         3:0] wq_beat_reg;
  reg                 stage_valid_reg;
  reg                 stage_rec_reg;
  reg                 stage_last_reg;
  reg                 w_valid_reg;
  reg  [      DW-1:0] w_data_reg;
  reg                 w_last_reg;
  wire                w_advance;
  wire                stage_advance;
  wire                stage_load;
  wire [      DW-1:0] ring_rd_data;
  wire                w_busy;

  // responses
  wire [         1:0] q_push;
  wire [         1:0] q_live;
  wire [         1:0] q_orphans;
  wire [         1:0] q_head_valid;
  wire [         1:0] q_head_drop;
  wire [         1:0] q_head_orphan;
  wire [         1:0] q_pop;
  wire [         1:0] q_tmo_valid;
  wire [         1:0] q_tmo_take;
  wire [      AW-1:0] store_head_addr;
  wire [      AW-1:0] store_tmo_addr;
  wire [      AW-1:0] record_tmo_addr;
  wire                store_head_last;
  wire                b_handshake;
  wire                b_store;
  wire                b_record;
  wire                b_known;
  wire                b_error;

  reg                 bev_valid_reg;
  reg                 bev_decerr_reg;
  reg  [      AW-1:0] bev_addr_reg;
  reg                 tmo_valid_reg;
  reg  [      AW-1:0] tmo_addr_reg;
  reg                 rec_done_reg;
  reg                 rec_err_reg;
  reg                 rec_timeout_reg;
  wire                record_response;
  wire                orphaning;

  assign eng_rst_n = rst_n && engine_rst_n;

  // store command queue
  smn_fifo #(
      .WIDTH(ST_CMD_W),
      .DEPTH(ST_CMD_DEPTH)
  ) u_st_cmdq (
      .clk(clk),
      .rst_n(eng_rst_n),
      .flush(abort),
      .in_valid(st_valid && st_ready),
      .in_ready(st_cmdq_ready),
      .in_data({st_mem_addr, st_spad_addr, st_row_bytes, st_rows, st_mem_stride, st_spad_stride}),
      .out_valid(st_cmd_valid),
      .out_ready(st_cmd_take),
      .out_data(st_cmd_data),
      .count(unused_st_cmd_count)
  );

  assign {st_cmd_mem_addr, st_cmd_spad_addr, st_cmd_row_bytes, st_cmd_rows, st_cmd_mem_stride,
      st_cmd_spad_stride} = st_cmd_data;
  assign st_ready = st_cmdq_ready && eng_rst_n && !abort;
  assign st_cmd_take = st_cmd_valid && gen_ready && !abort;

  smn_dma_burst #(
      .ROW_W(16),
      .CHAIN(1)
  ) u_st_burst (
      .clk            (clk),
      .rst_n          (eng_rst_n),
      .flush          (abort),
      .cmd_valid      (st_cmd_valid && !abort),
      .cmd_ready      (gen_ready),
      .cmd_mem_addr   (st_cmd_mem_addr),
      .cmd_spad_addr  (st_cmd_spad_addr),
      .cmd_row_bytes  (st_cmd_row_bytes),
      .cmd_rows       (st_cmd_rows),
      .cmd_mem_stride (st_cmd_mem_stride),
      .cmd_spad_stride(st_cmd_spad_stride),
      .burst_valid    (gen_valid),
      .burst_ready    (gen_take),
      .burst_mem_addr (gen_addr),
      .burst_spad_addr(gen_spad),
      .burst_beats    (gen_beats),
      .burst_last     (gen_last),
      .busy           (gen_busy)
  );

  // scratchpad reads, one slot of the ring reserved for each
  assign ring_room = ((reserve_ptr_reg - send_ptr_reg) != RING[PTR_W-1:0]);
  assign spr_req_valid = eng_rst_n && reader_active_reg && ring_room && !abort && !dropping_reg;
  assign spr_req_addr = reader_spad_reg;
  assign reader_handshake = spr_req_valid && spr_req_ready;
  assign gen_take = gen_valid && pend_in_ready && !abort &&
      (!reader_active_reg || (reader_handshake && reader_left_reg == 4'd1));

  always @(posedge clk) begin
    if (!eng_rst_n || abort) begin
      reader_active_reg <= 1'b0;
      reader_left_reg   <= 4'd0;
    end else begin
      if (gen_take) begin
        reader_active_reg <= 1'b1;
        reader_left_reg   <= gen_beats;
      end else if (reader_handshake) begin
        reader_left_reg <= reader_left_reg - 4'd1;
        if (reader_left_reg == 4'd1) begin
          reader_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gen_take) begin
      reader_spad_reg <= gen_spad;
      reader_last_reg <= gen_last;
    end else if (reader_handshake) begin
      reader_spad_reg <= reader_spad_reg + {{(SAW - 6) {1'b0}}, 6'd32};
    end
  end

  // Reads accepted before an abort still return. Their data is dropped, and
  // no new read is issued until the last of them is back, so the next
  // response always belongs to the oldest read in flight.
  assign flight_next = flight_reg + {{(PTR_W - 1) {1'b0}}, reader_handshake} -
      {{(PTR_W - 1) {1'b0}}, spr_rsp_valid};

  always @(posedge clk) begin
    if (!eng_rst_n) begin
      flight_reg   <= {PTR_W{1'b0}};
      dropping_reg <= 1'b0;
    end else begin
      flight_reg   <= flight_next;
      dropping_reg <= (abort || dropping_reg) && (flight_next != {PTR_W{1'b0}});
    end
  end

  assign beat_returns = spr_rsp_valid && !dropping_reg && !abort;

  // last beat of a store, by ring slot
  always @(posedge clk) begin
    if (reader_handshake) begin
      beat_end_reg[reserve_ptr_reg[RING_AW-1:0]] <= reader_last_reg && reader_left_reg == 4'd1;
    end
  end

  assign st_read_done = beat_returns && beat_end_reg[return_ptr_reg[RING_AW-1:0]];

  smn_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(16)
  ) u_pending (
      .clk      (clk),
      .rst_n    (eng_rst_n),
      .flush    (abort),
      .in_valid (gen_take),
      .in_ready (pend_in_ready),
      .in_data  ({gen_addr, gen_beats, gen_last}),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data (pend_data),
      .count    (unused_pend_count)
  );

  assign {pend_addr, pend_beats, pend_last} = pend_data;
  assign gathered = return_ptr_reg - issue_ptr_reg;
  assign poison_offset = poison_ptr_reg - issue_ptr_reg;
  assign pend_complete = pend_valid && (gathered >= {3'd0, pend_beats});
  assign pend_poisoned = poison_valid_reg && (poison_offset < {3'd0, pend_beats});

  always @(posedge clk) begin
    if (!eng_rst_n || abort) begin
      reserve_ptr_reg  <= issue_ptr_reg;
      return_ptr_reg   <= issue_ptr_reg;
      poison_valid_reg <= 1'b0;
    end else begin
      if (reader_handshake) begin
        reserve_ptr_reg <= reserve_ptr_reg + 1'b1;
      end
      if (beat_returns) begin
        return_ptr_reg <= return_ptr_reg + 1'b1;
        if (spr_rsp_poison && !poison_valid_reg) begin
          poison_valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (beat_returns && spr_rsp_poison && !poison_valid_reg) begin
      poison_ptr_reg <= return_ptr_reg;
    end
  end

  smn_ram_1r1w #(
      .WIDTH(DW),
      .DEPTH(RING)
  ) u_ring (
      .clk    (clk),
      .rd_en  (stage_load && !wq_rec),
      .rd_addr(send_ptr_reg[RING_AW-1:0]),
      .rd_data(ring_rd_data),
      .wr_en  (beat_returns),
      .wr_addr(return_ptr_reg[RING_AW-1:0]),
      .wr_data(spr_rsp_data)
  );

  // the completion record goes first and is never gated
  assign store_room = ({1'b0, store_count} + {6'd0, aw_valid_reg && (aw_id_reg == `SMN_ID_ACT_STORE)})
      < {1'b0, STORE_DEPTH[5:0]};
  assign record_room = ({1'b0, record_count} +
      {1'b0, aw_valid_reg && (aw_id_reg == `SMN_ID_RECORD)}) < RECORD_DEPTH[2:0];
  assign aw_free = !aw_valid_reg || m_axi_awready;
  assign aw_handshake = aw_valid_reg && m_axi_awready;
  assign aw_common = eng_rst_n && aw_free && !fence_reg && (total_reg < MAX_OUT);

  assign rec_ready = aw_common && !rec_busy_reg && !q_orphans[Q_RECORD] && record_room;
  assign rec_take = rec_valid && rec_ready;
  assign store_issue = aw_common && !rec_valid && pend_complete && !pend_poisoned &&
      write_gate_open && !abort && !q_orphans[Q_STORE] && store_room;
  assign pend_pop = store_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg  <= 1'b0;
      aw_cancel_reg <= 1'b0;
    end else if (rec_take || store_issue) begin
      aw_valid_reg  <= 1'b1;
      aw_cancel_reg <= 1'b0;
    end else begin
      if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      if (!engine_rst_n) begin
        aw_cancel_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      aw_id_reg <= `SMN_ID_RECORD;
      aw_addr_reg <= rec_addr;
      aw_beats_reg <= 4'd1;
      aw_last_reg <= 1'b1;
    end else if (store_issue) begin
      aw_id_reg <= `SMN_ID_ACT_STORE;
      aw_addr_reg <= pend_addr;
      aw_beats_reg <= pend_beats;
      aw_last_reg <= pend_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr_reg <= {PTR_W{1'b0}};
    end else if (store_issue) begin
      issue_ptr_reg <= issue_ptr_reg + {3'd0, pend_beats};
    end
  end

  assign m_axi_awvalid = aw_valid_reg && rst_n;
  assign m_axi_awid = aw_id_reg;
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {4'd0, aw_beats_reg - 4'd1};

  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg <= 6'd0;
    end else begin
      total_reg <= total_reg + {5'd0, rec_take || store_issue} - {5'd0, b_handshake && b_known};
    end
  end

  assign outstanding = total_reg;

  // completion record data stays until its beat is sent
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_busy_reg <= 1'b0;
    end else if (rec_take) begin
      rec_busy_reg <= 1'b1;
    end else if (stage_advance && stage_rec_reg) begin
      rec_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      rec_data_reg <= rec_data;
    end
  end

  // write data follows the address handshakes in order
  smn_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(32)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_handshake),
      .in_ready (unused_wq_ready),
      .in_data  ({aw_id_reg == `SMN_ID_RECORD, aw_beats_reg}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_data),
      .count    (unused_wq_count)
  );

  assign {wq_rec, wq_beats} = wq_data;

  // ring read stage, then the output register
  assign w_advance = !w_valid_reg || m_axi_wready;
  assign stage_advance = stage_valid_reg && w_advance;
  assign stage_load = wq_valid && (!stage_valid_reg || stage_advance);
  assign wq_pop = stage_load && (wq_beat_reg + 4'd1 == wq_beats);

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_beat_reg <= 4'd0;
      stage_valid_reg <= 1'b0;
      send_ptr_reg <= {PTR_W{1'b0}};
      w_valid_reg <= 1'b0;
    end else begin
      if (stage_load) begin
        wq_beat_reg <= wq_pop ? 4'd0 : wq_beat_reg + 4'd1;
        if (!wq_rec) begin
          send_ptr_reg <= send_ptr_reg + 1'b1;
        end
      end
      if (stage_load) begin
        stage_valid_reg <= 1'b1;
      end else if (stage_advance) begin
        stage_valid_reg <= 1'b0;
      end
      if (stage_advance) begin
        w_valid_reg <= 1'b1;
      end else if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      stage_rec_reg  <= wq_rec;
      stage_last_reg <= wq_pop;
    end
    if (stage_advance) begin
      w_data_reg <= stage_rec_reg ? rec_data_reg : ring_rd_data;
      w_last_reg <= stage_last_reg;
    end
  end

  assign m_axi_wvalid = w_valid_reg && rst_n;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wlast = w_last_reg;

  assign w_busy = wq_valid || stage_valid_reg || w_valid_reg || aw_valid_reg;

  // a new address waits until the data of every orphaned burst has gone,
  // because write data carries no identifier
  assign orphaning = (q_tmo_take != 2'd0) ||
      (!engine_rst_n && (store_count != 6'd0 || record_count != 2'd0 || aw_valid_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_reg <= 1'b0;
    end else if (orphaning && w_busy) begin
      fence_reg <= 1'b1;
    end else if (!w_busy) begin
      fence_reg <= 1'b0;
    end
  end

  assign fence = fence_reg;

  // write responses
  assign q_push[Q_STORE] = aw_handshake && (aw_id_reg == `SMN_ID_ACT_STORE);
  assign q_push[Q_RECORD] = aw_handshake && (aw_id_reg == `SMN_ID_RECORD);

  smn_dma_track #(
      .DEPTH       (STORE_DEPTH),
      .INFO_W      (1),
      .RESPONSE_LAG(0)
  ) u_store_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_rst_n(engine_rst_n),
      .abort_mark  (abort),
      .now         (now),
      .cfg_timeout (cfg_axi_timeout),
      .push        (q_push[Q_STORE]),
      .push_addr   (aw_addr_reg),
      .push_info   (aw_last_reg),
      .push_orphan (aw_cancel_reg),
      .count       (store_count),
      .live        (q_live[Q_STORE]),
      .orphans     (q_orphans[Q_STORE]),
      .head_valid  (q_head_valid[Q_STORE]),
      .head_addr   (store_head_addr),
      .head_info   (store_head_last),
      .head_drop   (q_head_drop[Q_STORE]),
      .head_orphan (q_head_orphan[Q_STORE]),
      .pop         (q_pop[Q_STORE]),
      .tmo_valid   (q_tmo_valid[Q_STORE]),
      .tmo_addr    (store_tmo_addr),
      .tmo_info    (unused_store_tmo_info),
      .tmo_head    (unused_store_tmo_head),
      .tmo_take    (q_tmo_take[Q_STORE])
  );

  smn_dma_track #(
      .DEPTH       (RECORD_DEPTH),
      .INFO_W      (1),
      .RESPONSE_LAG(0)
  ) u_record_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .engine_rst_n(engine_rst_n),
      .abort_mark  (1'b0),
      .now         (now),
      .cfg_timeout (cfg_axi_timeout),
      .push        (q_push[Q_RECORD]),
      .push_addr   (aw_addr_reg),
      .push_info   (1'b0),
      .push_orphan (aw_cancel_reg),
      .count       (record_count),
      .live        (q_live[Q_RECORD]),
      .orphans     (q_orphans[Q_RECORD]),
      .head_valid  (q_head_valid[Q_RECORD]),
      .head_addr   (unused_record_head_addr),
      .head_info   (unused_record_head_info),
      .head_drop   (q_head_drop[Q_RECORD]),
      .head_orphan (q_head_orphan[Q_RECORD]),
      .pop         (q_pop[Q_RECORD]),
      .tmo_valid   (q_tmo_valid[Q_RECORD]),
      .tmo_addr    (record_tmo_addr),
      .tmo_info    (unused_record_tmo_info),
      .tmo_head    (unused_record_tmo_head),
      .tmo_take    (q_tmo_take[Q_RECORD])
  );

  assign orphan_ids = q_orphans;

  // a response event holds bready low until the slot is taken
  assign m_axi_bready = rst_n && !bev_valid_reg;
  assign b_handshake = m_axi_bvalid && m_axi_bready;
  assign b_store = (m_axi_bid == `SMN_ID_ACT_STORE) && q_head_valid[Q_STORE];
  assign b_record = (m_axi_bid == `SMN_ID_RECORD) && q_head_valid[Q_RECORD];
  assign b_known = b_store || b_record;
  assign b_error = m_axi_bresp[1];
  assign q_pop[Q_STORE] = b_handshake && b_store;
  assign q_pop[Q_RECORD] = b_handshake && b_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      bev_valid_reg <= 1'b0;
    end else if (q_pop[Q_STORE] && !q_head_orphan[Q_STORE] && b_error) begin
      bev_valid_reg <= 1'b1;
    end else if (ev_ack[EV_BRESP]) begin
      bev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (q_pop[Q_STORE] && !q_head_orphan[Q_STORE] && b_error) begin
      bev_decerr_reg <= m_axi_bresp[0];
      bev_addr_reg   <= store_head_addr;
    end
  end

  assign st_done = q_pop[Q_STORE] && !q_head_drop[Q_STORE] && store_head_last && !abort;

  // A record that times out completes as failed once it is orphaned, because
  // its response may never come. The time-out event is its only fault.
  assign record_response = q_pop[Q_RECORD] && !q_head_orphan[Q_RECORD];

  always @(posedge clk) begin
    if (!eng_rst_n) begin
      rec_done_reg    <= 1'b0;
      rec_err_reg     <= 1'b0;
      rec_timeout_reg <= 1'b0;
    end else begin
      rec_done_reg    <= record_response || q_tmo_take[Q_RECORD];
      rec_err_reg     <= (record_response && b_error) || q_tmo_take[Q_RECORD];
      rec_timeout_reg <= q_tmo_take[Q_RECORD];
    end
  end

  assign rec_done = rec_done_reg;
  assign rec_err = rec_err_reg;
  assign rec_timeout = rec_timeout_reg;

  // response time-out
  assign q_tmo_take[Q_STORE] = q_tmo_valid[Q_STORE] && !tmo_valid_reg;
  assign q_tmo_take[Q_RECORD] = q_tmo_valid[Q_RECORD] && !tmo_valid_reg && !q_tmo_valid[Q_STORE];

  always @(posedge clk) begin
    if (!rst_n) begin
      tmo_valid_reg <= 1'b0;
    end else if (q_tmo_take != 2'd0) begin
      tmo_valid_reg <= 1'b1;
    end else if (ev_ack[EV_TMO]) begin
      tmo_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (q_tmo_take[Q_STORE]) begin
      tmo_addr_reg <= store_tmo_addr;
    end else if (q_tmo_take[Q_RECORD]) begin
      tmo_addr_reg <= record_tmo_addr;
    end
  end

  assign ev_pending = {tmo_valid_reg, bev_valid_reg};
  assign ev_codes = {`SMN_EV_AXI_TIMEOUT, bev_decerr_reg ? `SMN_EV_WR_DECERR : `SMN_EV_WR_SLVERR};
  assign ev_addrs = {tmo_addr_reg, bev_addr_reg};

  assign idle = !st_cmd_valid && !gen_busy && !pend_valid && !reader_active_reg && (flight_reg == {PTR_W{1'b0}}) &&
      (reserve_ptr_reg == issue_ptr_reg) && !(aw_valid_reg && !aw_cancel_reg) && (q_live == 2'd0) && !bev_valid_reg && !tmo_valid_reg;

endmodule
