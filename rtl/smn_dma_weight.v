`include "smn_defs.vh"

module smn_dma_weight #(
    parameter COUNT_W = 5
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // verilator lint_off SYMRSVDWORD
    input  wire                    abort,
    // verilator lint_on SYMRSVDWORD
    input  wire                    cmd_valid,
    output wire                    cmd_ready,
    input  wire [ `SMN_AXI_AW-1:0] cmd_mem_addr,
    input  wire [`SMN_SPAD_AW-1:0] cmd_spad_addr,
    input  wire [  `SMN_DIM_W+4:0] cmd_payload_bytes,
    input  wire [             7:0] cmd_blocks,
    input  wire [            15:0] cmd_tag,
    input  wire [            15:0] cmd_first_block,
    output wire                    burst_valid,
    input  wire                    burst_ready,
    output wire [ `SMN_AXI_AW-1:0] burst_mem_addr,
    output wire [             3:0] burst_beats,
    input  wire                    beat_valid,
    output wire                    beat_ready,
    input  wire [ `SMN_AXI_DW-1:0] beat_data,
    input  wire                    beat_bad,
    output wire                    wr_valid,
    input  wire                    wr_ready,
    output wire [`SMN_SPAD_AW-1:0] wr_addr,
    output wire [ `SMN_AXI_DW-1:0] wr_data,
    input  wire [     COUNT_W-1:0] write_count,
    input  wire [     COUNT_W-1:0] ack_count,
    output wire                    block_ok,
    output wire                    done,
    output wire                    ev_valid,
    output wire [ `SMN_CODE_W-1:0] ev_code,
    output wire [ `SMN_AXI_AW-1:0] ev_addr,
    input  wire                    ev_ack,
    output wire                    busy
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam DW = `SMN_AXI_DW;
  localparam PAY_W = `SMN_DIM_W + 5;
  localparam PBEAT_W = PAY_W - 5;
  localparam CMD_W = AW + SAW + PBEAT_W + 8 + 16 + 16;
  localparam BUF_W = 2 + SAW + DW;
  localparam VERDICT_W = 2;
  localparam REPORT_W = 2 + AW;
  localparam [3:0] VERDICT_ROOM = 4'd4;
  localparam LANDED_DEPTH = 8;

  // command parameters for the data side
  wire                 cmdq_in_valid;
  wire                 cmdq_in_ready;
  wire                 cmdq_valid;
  wire                 cmdq_pop;
  wire [    CMD_W-1:0] cmdq_data;
  wire [       AW-1:0] cur_mem_addr;
  wire [      SAW-1:0] cur_spad_addr;
  wire [  PBEAT_W-1:0] cur_pbeats;
  wire [          7:0] cur_blocks;
  wire [         15:0] cur_tag;
  wire [         15:0] cur_first_block;

  wire                 gen_cmd_valid;
  wire                 gen_cmd_ready;
  wire [         21:0] block_bytes;

  // sequencer
  reg  [  PBEAT_W-1:0] position_reg;
  reg  [          7:0] block_reg;
  reg  [       AW-1:0] block_addr_reg;
  reg  [      SAW-1:0] spad_reg;
  reg  [         31:0] expect_crc_reg;
  reg                  header_bad_reg;
  reg                  block_bad_reg;

  wire                 take_beat;
  wire                 is_header;
  wire                 is_last;
  wire [       AW-1:0] block_addr;
  wire [      SAW-1:0] beat_spad;
  wire                 header_bad;
  wire [         31:0] header_length;
  wire [         31:0] header_tag;

  // verdict
  reg                  pend_header_bad_reg;
  reg                  pend_block_bad_reg;
  reg                  pend_last_block_reg;
  reg  [         31:0] pend_crc_reg;
  reg  [       AW-1:0] pend_addr_reg;

  wire                 crc_valid;
  wire                 crc_last;
  wire [         31:0] crc_value;
  wire                 verdict_push;
  wire [VERDICT_W-1:0] verdict_in;
  wire                 verdict_valid;
  wire                 verdict_pop;
  wire [VERDICT_W-1:0] verdict_out;
  wire [          3:0] verdict_count;
  wire                 verdict_ok;
  wire                 verdict_last;
  reg  [          3:0] checks_reg;

  // events, raised as blocks land
  wire [ REPORT_W-1:0] report_in;
  wire                 report_valid;
  wire                 report_pop;
  wire [ REPORT_W-1:0] report_out;
  wire                 report_event;
  wire                 report_tag;
  wire                 report_raise;
  reg  [          3:0] landed_reg;
  reg  [          3:0] reported_reg;

  // write acknowledgements of landed blocks
  wire                 landed_push;
  wire                 landed_ready;
  wire                 landed_valid;
  wire                 landed_acked;
  wire [  COUNT_W-1:0] landed_target;
  wire [  COUNT_W-1:0] landed_lead;
  reg  [  COUNT_W-1:0] acked_lead_reg;
  wire                 verdict_acked;

  // write buffer
  wire                 buf_in_valid;
  wire                 buf_in_ready;
  wire [    BUF_W-1:0] buf_in_data;
  wire                 buf_valid;
  wire                 buf_pop;
  wire [    BUF_W-1:0] buf_data;
  wire                 buf_we;
  wire                 buf_block_end;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          2:0] buf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // outputs kept for other users of the shared blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          1:0] unused_cmdq_count;
  wire [      SAW-1:0] unused_burst_spad;
  wire                 unused_burst_last;
  wire                 unused_burst_busy;
  wire                 unused_verdict_ready;
  wire [          3:0] unused_landed_count;
  wire                 unused_report_ready;
  wire [          3:0] unused_report_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                  ev_valid_reg;
  reg                  ev_tag_reg;
  reg  [       AW-1:0] ev_addr_reg;

  // command intake
  assign cmd_ready = cmdq_in_ready && gen_cmd_ready && !abort;
  assign gen_cmd_valid = cmd_valid && cmdq_in_ready && !abort;
  assign cmdq_in_valid = cmd_valid && gen_cmd_ready && !abort;
  assign block_bytes = {1'b0, cmd_payload_bytes} + 22'd32;

  smn_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_cmdq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(abort),
      .in_valid(cmdq_in_valid),
      .in_ready(cmdq_in_ready),
      .in_data({
        cmd_mem_addr,
        cmd_spad_addr,
        cmd_payload_bytes[PAY_W-1:5],
        cmd_blocks,
        cmd_tag,
        cmd_first_block
      }),
      .out_valid(cmdq_valid),
      .out_ready(cmdq_pop),
      .out_data(cmdq_data),
      .count(unused_cmdq_count)
  );

  assign {cur_mem_addr, cur_spad_addr, cur_pbeats, cur_blocks, cur_tag, cur_first_block} = cmdq_data;

  smn_dma_burst #(
      .ROW_W (22),
      .PACKED(1)
  ) u_burst (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (abort),
      .cmd_valid      (gen_cmd_valid),
      .cmd_ready      (gen_cmd_ready),
      .cmd_mem_addr   (cmd_mem_addr),
      .cmd_spad_addr  ({SAW{1'b0}}),
      .cmd_row_bytes  (block_bytes),
      .cmd_rows       ({8'd0, cmd_blocks}),
      .cmd_mem_stride (32'd0),
      .cmd_spad_stride({SAW{1'b0}}),
      .burst_valid    (burst_valid),
      .burst_ready    (burst_ready),
      .burst_mem_addr (burst_mem_addr),
      .burst_spad_addr(unused_burst_spad),
      .burst_beats    (burst_beats),
      .burst_last     (unused_burst_last),
      .busy           (unused_burst_busy)
  );

  // block sequencer, fed in memory order
  assign is_header = (position_reg == {PBEAT_W{1'b0}});
  assign is_last = (position_reg == cur_pbeats);
  assign beat_ready = !cmdq_valid || is_header || (buf_in_ready && (verdict_count < VERDICT_ROOM));
  assign take_beat = beat_valid && beat_ready && cmdq_valid;
  assign block_addr = (block_reg == 8'd0) ? cur_mem_addr : block_addr_reg;
  assign beat_spad = (block_reg == 8'd0 && position_reg == {{(PBEAT_W - 1) {1'b0}}, 1'b1}) ?
      cur_spad_addr : spad_reg;

  assign header_length = beat_data[31:0];
  assign header_tag = beat_data[63:32];
  assign header_bad = (header_length != {{(32 - PAY_W) {1'b0}}, cur_pbeats, 5'd0}) ||
      (header_tag != {cur_tag, cur_first_block + {8'd0, block_reg}});

  assign cmdq_pop = take_beat && !is_header && is_last && (block_reg == cur_blocks - 8'd1);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      position_reg <= {PBEAT_W{1'b0}};
      block_reg <= 8'd0;
    end else if (take_beat) begin
      if (is_header) begin
        position_reg <= {{(PBEAT_W - 1) {1'b0}}, 1'b1};
      end else if (is_last) begin
        position_reg <= {PBEAT_W{1'b0}};
        block_reg <= cmdq_pop ? 8'd0 : block_reg + 8'd1;
      end else begin
        position_reg <= position_reg + {{(PBEAT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (take_beat) begin
      if (is_header) begin
        expect_crc_reg <= beat_data[95:64];
        header_bad_reg <= header_bad;
        block_bad_reg  <= beat_bad;
        block_addr_reg <= block_addr;
      end else begin
        spad_reg <= beat_spad + {{(SAW - 6) {1'b0}}, 6'd32};
        block_bad_reg <= block_bad_reg || beat_bad;
        if (is_last) begin
          block_addr_reg <= block_addr_reg + {{(AW - PAY_W) {1'b0}}, cur_pbeats, 5'd0} +
              {{(AW - 6) {1'b0}}, 6'd32};
        end
      end
    end
  end

  // payload crc
  smn_crc32 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_beat && !is_header),
      .in_first (position_reg == {{(PBEAT_W - 1) {1'b0}}, 1'b1}),
      .in_last  (is_last),
      .in_data  (beat_data),
      .out_valid(crc_valid),
      .out_last (crc_last),
      .out_crc  (crc_value)
  );

  // the next block's header may arrive before the crc is out, so the header's
  // verdict inputs are held here from the last payload beat on
  always @(posedge clk) begin
    if (take_beat && !is_header && is_last) begin
      pend_header_bad_reg <= header_bad_reg;
      pend_block_bad_reg <= block_bad_reg || beat_bad;
      pend_last_block_reg <= cmdq_pop;
      pend_crc_reg <= expect_crc_reg;
      pend_addr_reg <= block_addr_reg;
    end
  end

  assign verdict_push = crc_valid && crc_last && !abort;
  assign verdict_in = {
    !pend_header_bad_reg && !pend_block_bad_reg && (crc_value == pend_crc_reg), pend_last_block_reg
  };
  assign report_in = {
    !pend_block_bad_reg && (pend_header_bad_reg || (crc_value != pend_crc_reg)),
    pend_header_bad_reg,
    pend_addr_reg
  };

  smn_fifo #(
      .WIDTH(VERDICT_W),
      .DEPTH(8)
  ) u_verdict (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (verdict_push),
      .in_ready (unused_verdict_ready),
      .in_data  (verdict_in),
      .out_valid(verdict_valid),
      .out_ready(verdict_pop),
      .out_data (verdict_out),
      .count    (verdict_count)
  );

  smn_fifo #(
      .WIDTH(REPORT_W),
      .DEPTH(8)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (verdict_push),
      .in_ready (unused_report_ready),
      .in_data  (report_in),
      .out_valid(report_valid),
      .out_ready(report_pop),
      .out_data (report_out),
      .count    (unused_report_count)
  );

  // A failing block raises its event once it has landed, without waiting for
  // the acknowledgements of the blocks ahead of it or of its own writes.
  assign report_event = report_out[AW+1];
  assign report_tag = report_out[AW];
  assign report_pop = report_valid && (landed_reg != 4'd0) && (!report_event || !ev_valid_reg);
  assign report_raise = report_pop && report_event;

  // A passing block and the last block of a load wait for the acknowledgement
  // of their last write, so nothing that follows a pulse or the done can be
  // granted ahead of a buffered write of the load. A verdict leaves only after
  // its block's event.
  assign {verdict_ok, verdict_last} = verdict_out;
  assign verdict_pop = verdict_valid && (reported_reg != 4'd0 || report_pop) &&
      ((!verdict_ok && !verdict_last) || verdict_acked);

  // landed blocks ahead of the events, events ahead of the verdicts
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      landed_reg   <= 4'd0;
      reported_reg <= 4'd0;
      checks_reg   <= 4'd0;
    end else begin
      landed_reg   <= landed_reg + {3'd0, landed_push} - {3'd0, report_pop};
      reported_reg <= reported_reg + {3'd0, report_pop} - {3'd0, verdict_pop};
      checks_reg   <= checks_reg + {3'd0, take_beat && !is_header && is_last} - {3'd0, verdict_pop};
    end
  end

  // Each landed block keeps the write count of its last beat until the
  // acknowledgements reach it. The head is compared in every cycle, so the
  // counts modulo 2^COUNT_W never drift apart by half their range.
  assign landed_push = buf_pop && buf_block_end;

  smn_fifo #(
      .WIDTH(COUNT_W),
      .DEPTH(LANDED_DEPTH)
  ) u_landed (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (landed_push),
      .in_ready (landed_ready),
      .in_data  (write_count),
      .out_valid(landed_valid),
      .out_ready(landed_acked),
      .out_data (landed_target),
      .count    (unused_landed_count)
  );

  assign landed_lead  = ack_count - landed_target;
  assign landed_acked = landed_valid && !landed_lead[COUNT_W-1];

  // acknowledged blocks ahead of the oldest verdict, negative while verdicts
  // of failing blocks run ahead of their acknowledgements
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      acked_lead_reg <= {COUNT_W{1'b0}};
    end else begin
      acked_lead_reg <= acked_lead_reg + {{(COUNT_W - 1) {1'b0}}, landed_acked} -
          {{(COUNT_W - 1) {1'b0}}, verdict_pop};
    end
  end

  assign verdict_acked = !acked_lead_reg[COUNT_W-1] && (acked_lead_reg != {COUNT_W{1'b0}});

  assign block_ok = verdict_pop && verdict_ok && !abort;
  assign done = verdict_pop && verdict_last && !abort;

  // length, tag or crc event
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
    end else if (report_raise) begin
      ev_valid_reg <= 1'b1;
    end else if (ev_ack) begin
      ev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (report_raise) begin
      ev_tag_reg  <= report_tag;
      ev_addr_reg <= report_out[AW-1:0];
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_code = ev_tag_reg ? `SMN_EV_TAG_MISMATCH : `SMN_EV_CRC_MISMATCH;
  assign ev_addr = ev_addr_reg;

  // payload beats on their way to the scratchpad
  assign buf_in_valid = take_beat && !is_header;
  assign buf_in_data = {!beat_bad, is_last, beat_spad, beat_data};

  smn_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(4)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (buf_in_valid),
      .in_ready (buf_in_ready),
      .in_data  (buf_in_data),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data (buf_data),
      .count    (buf_count)
  );

  assign buf_we = buf_data[BUF_W-1];
  assign buf_block_end = buf_data[BUF_W-2];
  assign wr_addr = buf_data[DW+:SAW];
  assign wr_data = buf_data[DW-1:0];
  assign wr_valid = buf_valid && buf_we && (!buf_block_end || landed_ready);
  assign buf_pop = buf_valid && (!buf_block_end || landed_ready) && (!buf_we || wr_ready);

  assign busy = cmdq_valid || burst_valid || !gen_cmd_ready || buf_valid || verdict_valid ||
      (checks_reg != 4'd0) || ev_valid_reg || landed_valid;

endmodule
