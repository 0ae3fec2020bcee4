`include "smn_defs.vh"

module smn_requant #(
    parameter NUM_PE    = 32,
    parameter SAT_INC_W = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire                         abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                         idle,
    input  wire                         rc_valid,
    output wire                         rc_ready,
    input  wire                         rc_bank,
    // every mode is requantized alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `SMN_MODE_W-1:0] rc_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `SMN_SPAD_AW-1:0] rc_dst_addr,
    input  wire [                 15:0] rc_dst_pitch,
    input  wire [    `SMN_PSUM_ROW_W:0] rc_rows_valid,
    input  wire [                  5:0] rc_cols_valid,
    input  wire [                 31:0] rc_factor,
    input  wire [                  5:0] rc_shift,
    input  wire                         rc_gelu,
    input  wire                         rc_gelu_load,
    input  wire                         rc_residual,
    input  wire [     `SMN_SPAD_AW-1:0] rc_res_addr,
    input  wire [                  7:0] rc_res_scale,
    input  wire [                  5:0] rc_res_shift,
    output wire                         pass_done,
    input  wire [                  1:0] bank_full,
    output wire                         ps_rd_valid,
    output wire                         ps_rd_bank,
    output wire [  `SMN_PSUM_ROW_W-1:0] ps_rd_row,
    input  wire [NUM_PE*`SMN_ACC_W-1:0] ps_rd_data,
    input  wire [NUM_PE*`SMN_ACC_W-1:0] ps_rd_bias,
    output wire                         ps_release,
    output wire                         ps_release_bank,
    output wire                         rqr_req_valid,
    input  wire                         rqr_req_ready,
    output wire [     `SMN_SPAD_AW-1:0] rqr_req_addr,
    input  wire                         rqr_rsp_valid,
    input  wire [      `SMN_AXI_DW-1:0] rqr_rsp_data,
    input  wire                         rqr_rsp_poison,
    output wire                         rqw_req_valid,
    input  wire                         rqw_req_ready,
    output wire [     `SMN_SPAD_AW-1:0] rqw_req_addr,
    output wire [    2*`SMN_AXI_DW-1:0] rqw_req_wdata,
    output wire [  2*`SMN_AXI_DW/8-1:0] rqw_req_wstrb,
    input  wire                         rqw_wack,
    output wire [        SAT_INC_W-1:0] sat_inc
);

  localparam ACC_W = `SMN_ACC_W;
  localparam SAW = `SMN_SPAD_AW;
  localparam ROW_W = `SMN_PSUM_ROW_W;
  localparam LANES = NUM_PE / 2;
  localparam HALF_W = LANES * ACC_W;
  localparam ROW_BYTES_W = NUM_PE * 8;
  localparam HALF_BYTES_W = LANES * 8;
  localparam WIDE_W = 2 * `SMN_AXI_DW;
  localparam STRB_W = WIDE_W / 8;
  localparam WRITE_W = ROW_BYTES_W + 32;
  localparam TABLE_W = `SMN_TABLE_BYTES * 8;
  localparam TABLE_WORDS = `SMN_TABLE_BYTES / 8;
  localparam TABLE_CNT_W = 6;
  localparam LANE_STAGES = 9;
  localparam SAT_STAGE = LANE_STAGES - 1;
  localparam SAT_COUNT_W = $clog2(LANES + 1);

  // residual buffer, four rows cover the read latency at one row per two cycles
  localparam RES_DEPTH = 4;

  // reads in flight, enough for one table read per cycle well past the latency
  localparam TAGS = 16;
  localparam TAG_W = 4;

  // output buffer, deeper than the rows in flight between issue and write
  localparam OUT_DEPTH = 8;
  localparam OUT_PTR_W = 3;
  localparam OUT_ENTRY_W = ROW_BYTES_W + SAW - 2 + 6 + 2;

  // writes waiting for their acknowledgement, at most as many as the
  // scratchpad lets a port have outstanding
  localparam WACK_DEPTH = 8;
  localparam WACK_PTR_W = 3;

  localparam [1:0] IS_IDLE = 2'd0;
  localparam [1:0] IS_TABLE_WAIT = 2'd1;
  localparam [1:0] IS_TABLE = 2'd2;
  localparam [1:0] IS_ROWS = 2'd3;

  genvar lane;
  integer           k;
  integer           column;

  // contexts, one per bank
  reg     [    1:0] slot_busy_reg;
  reg     [SAW-1:0] ctx_dst_addr_reg  [0:1];
  reg     [   15:0] ctx_pitch_reg     [0:1];
  reg     [ROW_W:0] ctx_rows_reg      [0:1];
  reg     [    5:0] ctx_cols_reg      [0:1];
  reg     [   31:0] ctx_factor_reg    [0:1];
  reg     [    5:0] ctx_shift_reg     [0:1];
  reg     [    1:0] ctx_gelu_reg;
  reg     [    1:0] ctx_gelu_load_reg;
  reg     [    1:0] ctx_residual_reg;
  reg     [SAW-1:0] ctx_res_addr_reg  [0:1];
  reg     [    7:0] ctx_res_scale_reg [0:1];
  reg     [    5:0] ctx_res_shift_reg [0:1];

  assign rc_ready = rst_n && !abort && !slot_busy_reg[rc_bank];

  wire rc_take = rc_valid && rc_ready;

  always @(posedge clk) begin
    if (rc_take) begin
      ctx_dst_addr_reg[rc_bank]  <= rc_dst_addr;
      ctx_pitch_reg[rc_bank]     <= rc_dst_pitch;
      ctx_rows_reg[rc_bank]      <= rc_rows_valid;
      ctx_cols_reg[rc_bank]      <= rc_cols_valid;
      ctx_factor_reg[rc_bank]    <= rc_factor;
      ctx_shift_reg[rc_bank]     <= rc_shift;
      ctx_gelu_reg[rc_bank]      <= rc_gelu;
      ctx_gelu_load_reg[rc_bank] <= rc_gelu_load;
      ctx_residual_reg[rc_bank]  <= rc_residual;
      ctx_res_addr_reg[rc_bank]  <= rc_res_addr;
      ctx_res_scale_reg[rc_bank] <= rc_res_scale;
      ctx_res_shift_reg[rc_bank] <= rc_res_shift;
    end
  end

  // drain order of the contexts
  reg  [1:0] order_count_reg;
  reg        order_head_reg;
  reg        order_tail_reg;
  wire       order_pop;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      order_count_reg <= 2'd0;
    end else begin
      order_count_reg <= order_count_reg + {1'b0, rc_take} - {1'b0, order_pop};
    end
  end

  always @(posedge clk) begin
    if (order_pop) begin
      order_head_reg <= (order_count_reg == 2'd2) ? order_tail_reg : rc_bank;
    end else if (rc_take && (order_count_reg == 2'd0)) begin
      order_head_reg <= rc_bank;
    end
    if (rc_take) begin
      order_tail_reg <= rc_bank;
    end
  end

  // issue control
  reg [1:0] issue_state_reg;
  reg act_bank_reg;
  reg [ROW_W:0] act_rows_reg;
  reg act_residual_reg;
  reg [ROW_W:0] row_count_reg;
  reg [SAW-1:0] row_addr_reg;
  reg rd_valid_reg;
  reg [ROW_W:0] res_count_reg;
  reg [SAW-1:0] res_addr_reg;
  reg [TABLE_CNT_W-1:0] table_sent_reg;
  reg [TABLE_CNT_W-1:0] table_rcvd_reg;

  wire [ROW_W:0] row_next = row_count_reg + 1'b1;
  wire row_last = (row_next == act_rows_reg);
  wire lanes_busy;
  wire out_room;
  wire res_send;
  wire res_ready;
  wire table_rsp;

  wire issue_row = (issue_state_reg == IS_ROWS) && (row_count_reg != act_rows_reg) &&
                   bank_full[act_bank_reg] && !rd_valid_reg && out_room && res_ready;

  assign order_pop = (issue_state_reg == IS_ROWS) && issue_row && row_last;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      issue_state_reg <= IS_IDLE;
    end else begin
      case (issue_state_reg)
        IS_IDLE: begin
          if (order_count_reg != 2'd0) begin
            issue_state_reg <= ctx_gelu_load_reg[order_head_reg] ? IS_TABLE_WAIT : IS_ROWS;
          end
        end
        IS_TABLE_WAIT: begin
          if (!lanes_busy) begin
            issue_state_reg <= IS_TABLE;
          end
        end
        IS_TABLE: begin
          if (table_rsp && (table_rcvd_reg == TABLE_WORDS[TABLE_CNT_W-1:0] - 1'b1)) begin
            issue_state_reg <= IS_ROWS;
          end
        end
        default: begin
          if (order_pop) begin
            issue_state_reg <= IS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((issue_state_reg == IS_IDLE) && (order_count_reg != 2'd0)) begin
      act_bank_reg     <= order_head_reg;
      act_rows_reg     <= ctx_rows_reg[order_head_reg];
      act_residual_reg <= ctx_residual_reg[order_head_reg];
      row_count_reg    <= {(ROW_W + 1) {1'b0}};
      row_addr_reg     <= ctx_dst_addr_reg[order_head_reg];
      res_count_reg    <= {(ROW_W + 1) {1'b0}};
      res_addr_reg     <= ctx_res_addr_reg[order_head_reg];
    end else begin
      if (issue_row) begin
        row_count_reg <= row_next;
        row_addr_reg  <= row_addr_reg + {{(SAW - 16) {1'b0}}, ctx_pitch_reg[act_bank_reg]};
      end
      if (res_send) begin
        res_count_reg <= res_count_reg + 1'b1;
        res_addr_reg  <= res_addr_reg + {{(SAW - 16) {1'b0}}, ctx_pitch_reg[act_bank_reg]};
      end
    end
  end

  // read requests, gelu table words and residual rows
  reg [TAGS-1:0] tag_table_reg;
  reg [TAG_W-1:0] tag_write_reg;
  reg [TAG_W-1:0] tag_read_reg;
  reg [TAG_W:0] tag_count_reg;
  reg [TAG_W:0] tag_dropped_reg;
  reg rqr_valid_reg;
  reg [SAW-1:0] rqr_addr_reg;
  reg rqr_table_reg;
  wire [2:0] res_held;

  // reads issued and not yet answered, the one waiting at the port included
  wire [TAG_W:0] reads_out = tag_count_reg + {{TAG_W{1'b0}}, rqr_valid_reg};

  wire rqr_fire = rqr_req_valid && rqr_req_ready;
  wire rqr_free = !rqr_valid_reg || rqr_req_ready;
  wire read_room = reads_out < TAGS[TAG_W:0];
  wire table_want = (issue_state_reg == IS_TABLE) &&
                    (table_sent_reg != TABLE_WORDS[TABLE_CNT_W-1:0]);
  wire res_want = (issue_state_reg == IS_ROWS) && act_residual_reg &&
                  (res_count_reg != act_rows_reg) &&
                  ({3'b000, res_held} + {1'b0, reads_out} < RES_DEPTH[5:0]);
  wire table_send = rqr_free && read_room && table_want;
  assign res_send = rqr_free && read_room && !table_want && res_want;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rqr_valid_reg <= 1'b0;
    end else if (rqr_free) begin
      rqr_valid_reg <= table_send || res_send;
    end
  end

  always @(posedge clk) begin
    if (table_send) begin
      rqr_addr_reg <= {
        1'b1, {(SAW - 15) {1'b0}}, `SMN_PARAM_GELU + {5'd0, table_sent_reg[TABLE_CNT_W-2:0], 3'd0}
      };
      rqr_table_reg <= 1'b1;
    end else if (res_send) begin
      rqr_addr_reg  <= res_addr_reg;
      rqr_table_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      table_sent_reg <= {TABLE_CNT_W{1'b0}};
    end else if (issue_state_reg == IS_TABLE_WAIT) begin
      table_sent_reg <= {TABLE_CNT_W{1'b0}};
    end else if (table_send) begin
      table_sent_reg <= table_sent_reg + 1'b1;
    end
  end

  // Responses are matched to their reads in order, whatever their latency.
  // Reads in flight at an abort still return, so the abort only marks them
  // as dropped and they are counted out as they arrive.
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_write_reg   <= {TAG_W{1'b0}};
      tag_read_reg    <= {TAG_W{1'b0}};
      tag_count_reg   <= {(TAG_W + 1) {1'b0}};
      tag_dropped_reg <= {(TAG_W + 1) {1'b0}};
    end else begin
      if (rqr_fire) begin
        tag_write_reg <= tag_write_reg + 1'b1;
      end
      if (rqr_rsp_valid) begin
        tag_read_reg <= tag_read_reg + 1'b1;
      end
      tag_count_reg <= tag_count_reg + {{TAG_W{1'b0}}, rqr_fire} - {{TAG_W{1'b0}}, rqr_rsp_valid};
      if (abort) begin
        tag_dropped_reg <= tag_count_reg - {{TAG_W{1'b0}}, rqr_rsp_valid};
      end else if (rqr_rsp_valid && tag_dropped_reg != {(TAG_W + 1) {1'b0}}) begin
        tag_dropped_reg <= tag_dropped_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rqr_fire) begin
      tag_table_reg[tag_write_reg] <= rqr_table_reg;
    end
  end

  wire rsp_kept = rqr_rsp_valid && tag_dropped_reg == {(TAG_W + 1) {1'b0}} && !abort;
  assign table_rsp = rsp_kept && tag_table_reg[tag_read_reg];
  wire       res_push = rsp_kept && !tag_table_reg[tag_read_reg];

  // a pass that read a poisoned residual row or uses a poisoned table never
  // completes, and the abort that follows the scratchpad's event discards it
  reg  [1:0] poison_reg;
  reg        table_poison_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      table_poison_reg <= 1'b0;
    end else if (issue_state_reg == IS_TABLE_WAIT) begin
      table_poison_reg <= 1'b0;
    end else if (table_rsp && rqr_rsp_poison) begin
      table_poison_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      poison_reg <= 2'b00;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (rc_take && (rc_bank == k[0])) begin
          poison_reg[k] <= 1'b0;
        end else if ((act_bank_reg == k[0]) && ((res_push && rqr_rsp_poison) ||
                     (order_pop && ctx_gelu_reg[k] && table_poison_reg))) begin
          poison_reg[k] <= 1'b1;
        end
      end
    end
  end

  // gelu table
  reg [TABLE_W-1:0] table_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || (issue_state_reg == IS_TABLE_WAIT)) begin
      table_rcvd_reg <= {TABLE_CNT_W{1'b0}};
    end else if (table_rsp) begin
      table_rcvd_reg <= table_rcvd_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (table_rsp) begin
      table_reg[table_rcvd_reg[TABLE_CNT_W-2:0]*64+:64] <= rqr_rsp_data[63:0];
    end
  end

  // residual buffer, filled only as far as the reads that res_want allows
  wire [ROW_BYTES_W-1:0] res_row;
  wire [            2:0] res_fill;
  reg  [            2:1] fetch_pipe_reg;
  wire                   res_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   res_room;
  wire                   res_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  smn_fifo #(
      .WIDTH(ROW_BYTES_W),
      .DEPTH(RES_DEPTH)
  ) u_res_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (res_push),
      .in_ready (res_room),
      .in_data  (rqr_rsp_data[ROW_BYTES_W-1:0]),
      .out_valid(res_valid),
      .out_ready(res_pop),
      .out_data (res_row),
      .count    (res_fill)
  );

  // a row is issued only once its residual row is here and not yet claimed
  wire [2:0] rows_fetching = {2'b00, rd_valid_reg} + fetch_pipe_reg[1] + fetch_pipe_reg[2];
  assign res_held  = res_fill;
  assign res_ready = !act_residual_reg || (res_fill > rows_fetching);

  // partial-sum read, data two cycles after the request
  reg [ROW_W-1:0] rd_row_reg;
  reg [      2:0] fetch_bank_reg;
  reg [      2:0] fetch_last_reg;
  reg [      2:0] fetch_res_reg;
  // the write drops address bits 1 and 0, so the row carries bits 2 and up
  reg [  SAW-1:2] fetch_addr_reg [0:2];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rd_valid_reg   <= 1'b0;
      fetch_pipe_reg <= 2'd0;
    end else begin
      rd_valid_reg   <= issue_row;
      fetch_pipe_reg <= {fetch_pipe_reg[1], rd_valid_reg};
    end
  end

  always @(posedge clk) begin
    rd_row_reg        <= row_count_reg[ROW_W-1:0];
    fetch_bank_reg    <= {fetch_bank_reg[1:0], act_bank_reg};
    fetch_last_reg    <= {fetch_last_reg[1:0], row_last};
    fetch_res_reg     <= {fetch_res_reg[1:0], act_residual_reg};
    fetch_addr_reg[0] <= row_addr_reg[SAW-1:2];
    fetch_addr_reg[1] <= fetch_addr_reg[0];
    fetch_addr_reg[2] <= fetch_addr_reg[1];
  end

  // pulses are gated with the reset because the first cycle of a reset still
  // shows the registers of before, or random ones at power-up
  assign ps_rd_valid = rst_n && rd_valid_reg;
  assign ps_rd_bank  = fetch_bank_reg[0];
  assign ps_rd_row   = rd_row_reg;

  wire arrive = fetch_pipe_reg[2];
  assign res_pop = arrive && fetch_res_reg[2];

  // bank release once its last row is read
  reg release_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      release_reg <= 1'b0;
    end else begin
      release_reg <= arrive && fetch_last_reg[2];
    end
  end

  assign ps_release = rst_n && release_reg;

  // row split into two halves for the lanes
  reg                    upper_valid_reg;
  reg [      HALF_W-1:0] upper_acc_reg;
  reg [      HALF_W-1:0] upper_bias_reg;
  reg [HALF_BYTES_W-1:0] upper_res_reg;
  reg                    upper_bank_reg;
  reg                    upper_last_reg;
  reg [         SAW-1:2] upper_addr_reg;

  reg [      HALF_W-1:0] lane_acc_reg;
  reg [      HALF_W-1:0] lane_bias_reg;
  reg [HALF_BYTES_W-1:0] lane_res_reg;

  // every lane selects its context fields with a bank copy of its own,
  // which synthesis must keep apart, to keep the select's loads low
  (* keep *)
  reg [       LANES-1:0] lane_bank_reg;

  reg [   LANE_STAGES:0] stage_valid_reg;
  reg [   LANE_STAGES:0] stage_bank_reg;
  reg [   LANE_STAGES:0] stage_upper_reg;
  reg [   LANE_STAGES:0] stage_last_reg;
  reg [         SAW-1:2] stage_addr_reg  [0:LANE_STAGES];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      upper_valid_reg <= 1'b0;
      stage_valid_reg <= {(LANE_STAGES + 1) {1'b0}};
    end else begin
      upper_valid_reg <= arrive;
      stage_valid_reg <= {stage_valid_reg[LANE_STAGES-1:0], arrive || upper_valid_reg};
    end
  end

  always @(posedge clk) begin
    upper_acc_reg  <= ps_rd_data[HALF_W+:HALF_W];
    upper_bias_reg <= ps_rd_bias[HALF_W+:HALF_W];
    upper_res_reg  <= res_row[HALF_BYTES_W+:HALF_BYTES_W];
    upper_bank_reg <= fetch_bank_reg[2];
    upper_last_reg <= fetch_last_reg[2];
    upper_addr_reg <= fetch_addr_reg[2];

    if (upper_valid_reg) begin
      lane_acc_reg       <= upper_acc_reg;
      lane_bias_reg      <= upper_bias_reg;
      lane_res_reg       <= upper_res_reg;
      lane_bank_reg      <= {LANES{upper_bank_reg}};
      stage_bank_reg[0]  <= upper_bank_reg;
      stage_upper_reg[0] <= 1'b1;
      stage_last_reg[0]  <= upper_last_reg;
      stage_addr_reg[0]  <= upper_addr_reg;
    end else begin
      lane_acc_reg       <= ps_rd_data[HALF_W-1:0];
      lane_bias_reg      <= ps_rd_bias[HALF_W-1:0];
      lane_res_reg       <= res_row[HALF_BYTES_W-1:0];
      lane_bank_reg      <= {LANES{fetch_bank_reg[2]}};
      stage_bank_reg[0]  <= fetch_bank_reg[2];
      stage_upper_reg[0] <= 1'b0;
      stage_last_reg[0]  <= fetch_last_reg[2];
      stage_addr_reg[0]  <= fetch_addr_reg[2];
    end

    for (k = 1; k <= LANE_STAGES; k = k + 1) begin
      stage_bank_reg[k]  <= stage_bank_reg[k-1];
      stage_upper_reg[k] <= stage_upper_reg[k-1];
      stage_last_reg[k]  <= stage_last_reg[k-1];
      stage_addr_reg[k]  <= stage_addr_reg[k-1];
    end
  end

  // bank of the release, registered beside release_reg
  assign ps_release_bank = upper_bank_reg;

  assign lanes_busy = (fetch_pipe_reg != 2'd0) || rd_valid_reg || upper_valid_reg ||
                      (stage_valid_reg[LANE_STAGES-1:0] != {LANE_STAGES{1'b0}});

  // lanes
  wire [HALF_BYTES_W-1:0] lane_result;
  wire [       LANES-1:0] lane_sat;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      smn_requant_lane u_lane (
          .clk        (clk),
          .acc        (lane_acc_reg[lane*ACC_W+:ACC_W]),
          .bias       (lane_bias_reg[lane*ACC_W+:ACC_W]),
          .residual   (lane_res_reg[lane*8+:8]),
          .factor     (ctx_factor_reg[lane_bank_reg[lane]]),
          .res_scale  (ctx_res_scale_reg[lane_bank_reg[lane]]),
          .res_shift  (ctx_res_shift_reg[lane_bank_reg[lane]]),
          .shift      (ctx_shift_reg[lane_bank_reg[lane]]),
          .res_enable (ctx_residual_reg[lane_bank_reg[lane]]),
          .gelu_enable(ctx_gelu_reg[lane_bank_reg[lane]]),
          .gelu_table (table_reg),
          .result     (lane_result[lane*8+:8]),
          .saturated  (lane_sat[lane])
      );
    end
  endgenerate

  // saturation count over the written columns
  reg  [SAT_COUNT_W-1:0] sat_inc_reg;
  reg  [SAT_COUNT_W-1:0] sat_sum;
  wire [            5:0] sat_cols = ctx_cols_reg[stage_bank_reg[SAT_STAGE]];

  always @(*) begin
    sat_sum = {SAT_COUNT_W{1'b0}};
    for (column = 0; column < LANES; column = column + 1) begin
      if (lane_sat[column] && ((stage_upper_reg[SAT_STAGE] ? LANES : 0) + column < sat_cols)) begin
        sat_sum = sat_sum + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      sat_inc_reg <= {SAT_COUNT_W{1'b0}};
    end else begin
      sat_inc_reg <= stage_valid_reg[SAT_STAGE] ? sat_sum : {SAT_COUNT_W{1'b0}};
    end
  end

  assign sat_inc = rst_n ? {{(SAT_INC_W - SAT_COUNT_W) {1'b0}}, sat_inc_reg} : {SAT_INC_W{1'b0}};

  // row assembly and output buffer
  reg  [HALF_BYTES_W-1:0] lower_result_reg;
  wire [ OUT_ENTRY_W-1:0] out_head;
  wire [     OUT_PTR_W:0] out_fill;
  reg  [     OUT_PTR_W:0] rows_flight_reg;
  wire                    out_push;
  wire                    out_pop;
  wire                    out_valid;
  // out_room keeps a slot for every row in flight
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    out_free;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage_valid_reg[LANE_STAGES] && !stage_upper_reg[LANE_STAGES]) begin
      lower_result_reg <= lane_result;
    end
  end

  assign out_push = stage_valid_reg[LANE_STAGES] && stage_upper_reg[LANE_STAGES];

  wire [OUT_ENTRY_W-1:0] out_entry = {
    stage_bank_reg[LANE_STAGES],
    stage_last_reg[LANE_STAGES],
    ctx_cols_reg[stage_bank_reg[LANE_STAGES]],
    stage_addr_reg[LANE_STAGES],
    lane_result,
    lower_result_reg
  };

  smn_fifo #(
      .WIDTH(OUT_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (out_push),
      .in_ready (out_free),
      .in_data  (out_entry),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_fill)
  );

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rows_flight_reg <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      rows_flight_reg <= rows_flight_reg + {{OUT_PTR_W{1'b0}}, issue_row} -
                         {{OUT_PTR_W{1'b0}}, out_push};
    end
  end

  assign out_room = (rows_flight_reg + out_fill) < OUT_DEPTH[OUT_PTR_W:0];

  // scratchpad write, a 64-byte window at the 8-byte boundary below the row
  // requests are withdrawn while abort is high, so an aborted pass writes
  // nothing from the first cycle of the abort on
  wire [ROW_BYTES_W-1:0] head_bytes = out_head[ROW_BYTES_W-1:0];
  wire [        SAW-1:2] head_addr = out_head[ROW_BYTES_W+:SAW-2];
  wire [            5:0] head_cols = out_head[ROW_BYTES_W+SAW-2+:6];
  wire                   head_last = out_head[ROW_BYTES_W+SAW+4];
  wire                   head_bank = out_head[ROW_BYTES_W+SAW+5];

  // the byte mask is a thermometer of the column count, so no carry chain
  // follows the queue's read
  wire [     STRB_W-1:0] head_mask;
  genvar strobe;
  generate
    for (strobe = 0; strobe < STRB_W; strobe = strobe + 1) begin : g_mask
      localparam [6:0] INDEX = strobe;
      assign head_mask[strobe] = {1'b0, head_cols} > INDEX;
    end
  endgenerate

  // only the row and its 4-byte offset are registered, since the rest of
  // the window and the low address bits are always zero
  reg                rqw_valid_reg;
  reg  [    SAW-1:3] rqw_addr_reg;
  reg  [WRITE_W-1:0] rqw_data_reg;
  reg  [ STRB_W-1:0] rqw_strb_reg;
  reg                rqw_last_reg;
  reg                rqw_bank_reg;

  wire               rqw_fire = rqw_req_valid && rqw_req_ready;
  wire               rqw_free = !rqw_valid_reg || rqw_req_ready;
  wire               wack_room;
  assign out_pop = rqw_free && wack_room && out_valid;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rqw_valid_reg <= 1'b0;
    end else if (rqw_free) begin
      rqw_valid_reg <= out_pop;
    end
  end

  always @(posedge clk) begin
    if (out_pop) begin
      rqw_addr_reg <= head_addr[SAW-1:3];
      rqw_data_reg <= head_addr[2] ? {head_bytes, 32'd0} : {32'd0, head_bytes};
      rqw_strb_reg <= head_addr[2] ? {head_mask[STRB_W-5:0], 4'd0} : head_mask;
      rqw_last_reg <= head_last;
      rqw_bank_reg <= head_bank;
    end
  end

  assign rqr_req_valid = rst_n && !abort && rqr_valid_reg;
  assign rqr_req_addr  = rqr_addr_reg;
  assign rqw_req_valid = rst_n && !abort && rqw_valid_reg;
  assign rqw_req_addr  = {rqw_addr_reg, 3'd0};
  assign rqw_req_wdata = {{(WIDE_W - WRITE_W) {1'b0}}, rqw_data_reg};
  assign rqw_req_wstrb = rqw_strb_reg;

  // writes waiting for their acknowledgement, with the bank and pass end of
  // each; an abort keeps the queue, because the scratchpad still
  // acknowledges what it accepted
  wire wack_owed;
  wire wack_take = rqw_wack && wack_owed;
  wire [1:0] wack_head;
  wire [WACK_PTR_W:0] wack_wait;
  reg [WACK_PTR_W:0] wack_stale_reg;
  wire wack_end = wack_take && wack_head[0] && (wack_stale_reg == {(WACK_PTR_W + 1) {1'b0}});
  wire wack_end_bank = wack_head[1];
  // wack_room keeps the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire wack_free;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wack_room = ({1'b0, wack_wait} + {{(WACK_PTR_W + 1) {1'b0}}, rqw_valid_reg}) <
      WACK_DEPTH[WACK_PTR_W+1:0];

  smn_fifo #(
      .WIDTH(2),
      .DEPTH(WACK_DEPTH)
  ) u_wack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rqw_fire),
      .in_ready (wack_free),
      .in_data  ({rqw_bank_reg, rqw_last_reg}),
      .out_valid(wack_owed),
      .out_ready(rqw_wack),
      .out_data (wack_head),
      .count    (wack_wait)
  );

  // The writes queued at an abort belong to the aborted pass, so their pass
  // ends are dropped by counting them out instead of clearing their flags.
  always @(posedge clk) begin
    if (!rst_n) begin
      wack_stale_reg <= {(WACK_PTR_W + 1) {1'b0}};
    end else if (abort) begin
      wack_stale_reg <= wack_wait - {{WACK_PTR_W{1'b0}}, wack_take};
    end else if (wack_take && (wack_stale_reg != {(WACK_PTR_W + 1) {1'b0}})) begin
      wack_stale_reg <= wack_stale_reg - 1'b1;
    end
  end

  // pass completion, the context is free once its last write is acknowledged
  reg pass_done_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pass_done_reg <= 1'b0;
      slot_busy_reg <= 2'b00;
    end else begin
      pass_done_reg <= wack_end && !poison_reg[wack_end_bank];
      for (k = 0; k < 2; k = k + 1) begin
        if (rc_take && (rc_bank == k[0])) begin
          slot_busy_reg[k] <= 1'b1;
        end else if (wack_end && (wack_end_bank == k[0]) && !poison_reg[k]) begin
          slot_busy_reg[k] <= 1'b0;
        end
      end
    end
  end

  assign pass_done = rst_n && pass_done_reg;

  assign idle = (slot_busy_reg == 2'b00) && (order_count_reg == 2'd0) &&
                (issue_state_reg == IS_IDLE) && !rqr_valid_reg && (tag_count_reg == {(TAG_W + 1) {1'b0}}) &&
                !lanes_busy && !stage_valid_reg[LANE_STAGES] && !out_valid &&
                !rqw_valid_reg && !pass_done_reg && !wack_owed;

endmodule
