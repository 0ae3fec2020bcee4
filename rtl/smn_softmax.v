`include "smn_defs.vh"

module smn_softmax (
    input  wire                     clk,
    input  wire                     rst_n,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    input  wire                     sx_valid,
    output wire                     sx_ready,
    input  wire [ `SMN_SPAD_AW-1:0] sx_src_addr,
    input  wire [ `SMN_SPAD_AW-1:0] sx_dst_addr,
    input  wire [             15:0] sx_src_pitch,
    input  wire [             15:0] sx_dst_pitch,
    input  wire [   `SMN_SEQ_W-1:0] sx_rows,
    input  wire [   `SMN_SEQ_W-1:0] sx_keys,
    output wire                     sx_done,
    input  wire [  `SMN_MASK_W-1:0] job_mask,
    output wire                     smx_req_valid,
    input  wire                     smx_req_ready,
    output wire                     smx_req_write,
    output wire [ `SMN_SPAD_AW-1:0] smx_req_addr,
    output wire [  `SMN_AXI_DW-1:0] smx_req_wdata,
    output wire [`SMN_AXI_DW/8-1:0] smx_req_wstrb,
    input  wire                     smx_rsp_valid,
    input  wire [  `SMN_AXI_DW-1:0] smx_rsp_data,
    input  wire                     smx_rsp_poison,
    input  wire                     smx_wack
);

  localparam SAW = `SMN_SPAD_AW;
  localparam DW = `SMN_AXI_DW;
  localparam STRB_W = DW / 8;
  localparam SEQ_W = `SMN_SEQ_W;
  localparam MASK_W = `SMN_MASK_W;
  localparam FLIGHT_W = 7;
  localparam TABLE_W = `SMN_TABLE_BYTES * 8;
  localparam TABLE_WORDS = `SMN_TABLE_BYTES / 8;
  localparam TABLE_CNT_W = 6;
  localparam BEAT_W = 4;
  localparam [SAW-1:0] BEAT_STEP = `SMN_BEAT_BYTES;
  localparam SUM_W = 17;
  localparam RECIP_W = 25;

  // row buffers of 32-byte beats, rings shared by every row in flight
  localparam RING_DEPTH = 64;
  localparam RING_PTR_W = 6;
  localparam RING_CNT_W = 7;

  // row maxima, reciprocals and output beats waiting for the next pass
  localparam MAX_DEPTH = 8;
  localparam MAX_PTR_W = 3;
  localparam RECIP_DEPTH = 16;
  localparam RECIP_PTR_W = 4;
  localparam OUT_DEPTH = 8;
  localparam OUT_PTR_W = 3;

  // a step writes at most 512 rows of 16 beats
  localparam WACK_W = 14;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_TABLE = 2'd1;
  localparam [1:0] ST_ROWS = 2'd2;
  localparam [1:0] ST_HOLD = 2'd3;

  // step
  reg [1:0] state_reg;
  reg [MASK_W-1:0] valid_keys_reg;
  reg [BEAT_W-1:0] last_beat_reg;
  reg [STRB_W-1:1] last_strb_reg;
  reg [SEQ_W-1:0] rows_reg;
  reg [15:0] src_pitch_reg;
  reg [15:0] dst_pitch_reg;
  reg poisoned_reg;
  reg writes_done_reg;
  reg done_reg;

  reg req_valid_reg;
  reg [FLIGHT_W-1:0] flight_reg;
  reg [WACK_W-1:0] wack_count_reg;

  // 512 keys wrap to beat 15
  wire [BEAT_W-1:0] keys_last_beat = sx_keys[8:5] - {3'd0, sx_keys[4:0] == 5'd0};
  wire sx_take = sx_valid && sx_ready;
  wire step_end = (state_reg == ST_ROWS) && writes_done_reg && (wack_count_reg == {WACK_W{1'b0}});

  wire max_busy;
  wire exp_busy;
  wire norm_busy;

  // the row and beat credits keep every queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire max_room;
  wire recip_room;
  wire out_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // the step is held until its done pulse, so the next one is taken after it
  assign idle = (state_reg == ST_IDLE) && !done_reg && (flight_reg == {FLIGHT_W{1'b0}}) &&
                (wack_count_reg == {WACK_W{1'b0}}) && !req_valid_reg && !max_busy && !exp_busy &&
                !norm_busy;
  assign sx_ready = rst_n && !abort && idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_beat_reg <= {BEAT_W{1'b0}};
      rows_reg      <= {SEQ_W{1'b0}};
    end else if (sx_take) begin
      last_beat_reg <= keys_last_beat;
      rows_reg      <= sx_rows;
    end
  end

  // the last beat of a row holds at least one key, so strobe bit 0 is always
  // set and only the bits above it are held
  always @(posedge clk) begin
    if (sx_take) begin
      valid_keys_reg <= job_mask & ~({MASK_W{1'b1}} << sx_keys);
      last_strb_reg  <= (sx_keys[4:0] == 5'd0) ? {(STRB_W - 1) {1'b1}} :
                        ({{(STRB_W - 2) {1'b0}}, 1'b1} << (sx_keys[4:0] - 1'b1)) - 1'b1;
      src_pitch_reg <= sx_src_pitch;
      dst_pitch_reg <= sx_dst_pitch;
    end
  end

  wire table_pick;
  wire table_last;
  wire read_pick;
  wire write_pick;
  wire rsp_poisoned;
  wire write_fire;
  wire last_fire;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg       <= ST_IDLE;
      poisoned_reg    <= 1'b0;
      writes_done_reg <= 1'b0;
      done_reg        <= 1'b0;
    end else begin
      done_reg <= step_end && !poisoned_reg;
      if (sx_take) begin
        poisoned_reg    <= 1'b0;
        writes_done_reg <= 1'b0;
      end else begin
        if (rsp_poisoned) begin
          poisoned_reg <= 1'b1;
        end
        if (last_fire) begin
          writes_done_reg <= 1'b1;
        end
      end
      case (state_reg)
        ST_IDLE: begin
          if (sx_take) begin
            state_reg <= ST_TABLE;
          end
        end
        ST_TABLE: begin
          if (table_pick && table_last) begin
            state_reg <= ST_ROWS;
          end
        end
        ST_ROWS: begin
          if (step_end) begin
            state_reg <= poisoned_reg ? ST_HOLD : ST_IDLE;
          end
        end
        default: begin
          // a poisoned step waits here for the abort that discards it
          state_reg <= ST_HOLD;
        end
      endcase
    end
  end

  assign sx_done = rst_n && !abort && done_reg;

  // request sources
  reg [TABLE_CNT_W-1:0] table_sent_reg;
  reg [SEQ_W-1:0] rd_row_reg;
  reg [BEAT_W-1:0] rd_beat_reg;
  reg [SAW-1:0] rd_row_addr_reg;
  reg [SAW-1:0] rd_addr_reg;
  reg [RING_CNT_W-1:0] score_count_reg;
  reg [MAX_PTR_W:0] max_rows_reg;
  wire [OUT_PTR_W:0] out_fill;

  wire port_free = !req_valid_reg || smx_req_ready;
  wire pick_enable = port_free && !abort;
  wire rd_row_end = (rd_beat_reg == last_beat_reg);
  wire [SAW-1:0] rd_next_row_addr = rd_row_addr_reg + {{(SAW - 16) {1'b0}}, src_pitch_reg};

  wire table_want = (state_reg == ST_TABLE);
  wire                   read_want = (state_reg == ST_ROWS) && (rd_row_reg != rows_reg) &&
                                     (score_count_reg != RING_DEPTH[RING_CNT_W-1:0]) &&
                                     ((rd_beat_reg != {BEAT_W{1'b0}}) ||
                                      (max_rows_reg != MAX_DEPTH[MAX_PTR_W:0]));
  wire write_want;
  assign table_last = (table_sent_reg == TABLE_WORDS[TABLE_CNT_W-1:0] - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || sx_take) begin
      table_sent_reg <= {TABLE_CNT_W{1'b0}};
      rd_row_reg     <= {SEQ_W{1'b0}};
      rd_beat_reg    <= {BEAT_W{1'b0}};
    end else begin
      if (table_pick) begin
        table_sent_reg <= table_sent_reg + 1'b1;
      end
      if (read_pick) begin
        rd_row_reg  <= rd_row_end ? rd_row_reg + 1'b1 : rd_row_reg;
        rd_beat_reg <= rd_row_end ? {BEAT_W{1'b0}} : rd_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sx_take) begin
      rd_row_addr_reg <= sx_src_addr;
      rd_addr_reg     <= sx_src_addr;
    end else if (read_pick) begin
      if (rd_row_end) begin
        rd_row_addr_reg <= rd_next_row_addr;
        rd_addr_reg     <= rd_next_row_addr;
      end else begin
        rd_addr_reg <= rd_addr_reg + BEAT_STEP;
      end
    end
  end

  // output beat addresses and strobes
  reg  [ SEQ_W-1:0] wr_row_reg;
  reg  [BEAT_W-1:0] wr_beat_reg;
  reg  [   SAW-1:0] wr_row_addr_reg;
  reg  [   SAW-1:0] wr_addr_reg;

  wire              wr_row_end = (wr_beat_reg == last_beat_reg);
  wire [   SAW-1:0] wr_next_row_addr = wr_row_addr_reg + {{(SAW - 16) {1'b0}}, dst_pitch_reg};
  wire [ SEQ_W-1:0] wr_row_next = wr_row_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || sx_take) begin
      wr_row_reg  <= {SEQ_W{1'b0}};
      wr_beat_reg <= {BEAT_W{1'b0}};
    end else if (write_pick) begin
      wr_row_reg  <= wr_row_end ? wr_row_next : wr_row_reg;
      wr_beat_reg <= wr_row_end ? {BEAT_W{1'b0}} : wr_beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sx_take) begin
      wr_row_addr_reg <= sx_dst_addr;
      wr_addr_reg     <= sx_dst_addr;
    end else if (write_pick) begin
      if (wr_row_end) begin
        wr_row_addr_reg <= wr_next_row_addr;
        wr_addr_reg     <= wr_next_row_addr;
      end else begin
        wr_addr_reg <= wr_addr_reg + BEAT_STEP;
      end
    end
  end

  // Beats go in pairs of one kind, an even beat and the odd one after it.
  // The scratchpad reserves a port's next banks by the lane stride of its
  // last requests, and reads and writes mixed beat by beat break that
  // stride at a cost of about two cycles a row.
  wire write_pair = (out_fill > {{OUT_PTR_W{1'b0}}, 1'b1}) || (write_want && wr_row_end);
  wire write_second = wr_beat_reg[0] && write_want;
  wire read_second = rd_beat_reg[0] && read_want;
  wire write_first = !wr_beat_reg[0] && write_pair;
  wire write_go = write_second || (!read_second && write_first);

  // writes go first at a pair boundary, so the output drains and the reads
  // fill the other cycles
  assign write_pick = pick_enable && write_go;
  assign table_pick = pick_enable && !write_go && table_want;
  assign read_pick  = pick_enable && !write_go && !table_want && read_want;

  // request register
  reg               req_write_reg;
  reg               req_last_reg;
  reg  [   SAW-1:0] req_addr_reg;
  reg  [    DW-1:0] req_wdata_reg;
  reg  [STRB_W-1:1] req_wstrb_reg;
  wire [    DW-1:0] out_head;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      req_valid_reg <= 1'b0;
    end else if (port_free) begin
      req_valid_reg <= write_pick || table_pick || read_pick;
    end
  end

  always @(posedge clk) begin
    if (write_pick) begin
      req_write_reg <= 1'b1;
      req_last_reg  <= wr_row_end && (wr_row_next == rows_reg);
      req_addr_reg  <= wr_addr_reg;
      req_wdata_reg <= out_head;
      req_wstrb_reg <= wr_row_end ? last_strb_reg : {(STRB_W - 1) {1'b1}};
    end else if (table_pick) begin
      req_write_reg <= 1'b0;
      req_last_reg <= 1'b0;
      req_addr_reg <= {
        1'b1, {(SAW - 15) {1'b0}}, `SMN_PARAM_EXP + {5'd0, table_sent_reg[TABLE_CNT_W-2:0], 3'd0}
      };
      req_wstrb_reg <= {(STRB_W - 1) {1'b0}};
    end else if (read_pick) begin
      req_write_reg <= 1'b0;
      req_last_reg  <= 1'b0;
      req_addr_reg  <= rd_addr_reg;
      req_wstrb_reg <= {(STRB_W - 1) {1'b0}};
    end
  end

  // strobe bit 0 is set for every write and for no read, so the write flag
  // drives it
  assign smx_req_valid = rst_n && !abort && req_valid_reg;
  assign smx_req_write = req_write_reg;
  assign smx_req_addr  = req_addr_reg;
  assign smx_req_wdata = req_wdata_reg;
  assign smx_req_wstrb = {req_wstrb_reg, req_write_reg};

  wire fire = smx_req_valid && smx_req_ready;
  wire read_fire = fire && !req_write_reg;
  assign write_fire = fire && req_write_reg;
  assign last_fire  = write_fire && req_last_reg;

  // write acknowledgements of an aborted step still arrive and are counted
  // down, so the counter is cleared by reset alone
  // both sums are formed ahead of the handshake, because the port's ready
  // arrives late in the cycle
  wire [WACK_W-1:0] wack_kept = wack_count_reg - {{(WACK_W - 1) {1'b0}}, smx_wack};
  wire [WACK_W-1:0] wack_added = wack_count_reg + {{(WACK_W - 1) {1'b0}}, !smx_wack};

  always @(posedge clk) begin
    if (!rst_n) begin
      wack_count_reg <= {WACK_W{1'b0}};
    end else begin
      wack_count_reg <= write_fire ? wack_added : wack_kept;
    end
  end

  // Responses come back in request order with no bound on their latency, so
  // they are matched by count. The reads in flight at an abort are marked
  // dropped and their data is thrown away as it returns, and only reset
  // clears the counts. At most the table and a full ring are in flight.
  reg [FLIGHT_W-1:0] dropped_reg;

  wire [FLIGHT_W-1:0] flight_kept = flight_reg - {{(FLIGHT_W - 1) {1'b0}}, smx_rsp_valid};
  wire [FLIGHT_W-1:0] flight_added = flight_reg + {{(FLIGHT_W - 1) {1'b0}}, !smx_rsp_valid};
  wire dropping = abort || (dropped_reg != {FLIGHT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg  <= {FLIGHT_W{1'b0}};
      dropped_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= read_fire ? flight_added : flight_kept;
      // no request is presented during an abort
      if (abort) begin
        dropped_reg <= flight_kept;
      end else if (smx_rsp_valid && dropping) begin
        dropped_reg <= dropped_reg - 1'b1;
      end
    end
  end

  // the table words are the first responses of a step
  reg  [TABLE_CNT_W-1:0] table_rcvd_reg;

  wire                   table_open = (table_rcvd_reg != TABLE_WORDS[TABLE_CNT_W-1:0]);
  wire                   rsp_take = smx_rsp_valid && !dropping;
  wire                   table_rsp = rsp_take && table_open;
  wire                   beat_rsp = rsp_take && !table_open;
  assign rsp_poisoned = rsp_take && smx_rsp_poison;

  // exponential table
  reg [TABLE_W-1:0] table_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || sx_take) begin
      table_rcvd_reg <= {TABLE_CNT_W{1'b0}};
    end else if (table_rsp) begin
      table_rcvd_reg <= table_rcvd_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (table_rsp) begin
      table_reg[table_rcvd_reg[TABLE_CNT_W-2:0]*64+:64] <= smx_rsp_data[63:0];
    end
  end

  // score beats into the first row buffer and the maximum pass
  reg [    BEAT_W-1:0] rsp_beat_reg;
  reg [RING_PTR_W-1:0] score_wr_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rsp_beat_reg     <= {BEAT_W{1'b0}};
      score_wr_ptr_reg <= {RING_PTR_W{1'b0}};
    end else if (beat_rsp) begin
      rsp_beat_reg     <= (rsp_beat_reg == last_beat_reg) ? {BEAT_W{1'b0}} : rsp_beat_reg + 1'b1;
      score_wr_ptr_reg <= score_wr_ptr_reg + 1'b1;
    end
  end

  wire                  score_rd_en;
  wire [RING_PTR_W-1:0] score_rd_addr;
  wire [        DW-1:0] score_rd_data;

  smn_ram_1r1w #(
      .WIDTH(DW),
      .DEPTH(RING_DEPTH)
  ) u_score_ram (
      .clk    (clk),
      .rd_en  (score_rd_en),
      .rd_addr(score_rd_addr),
      .rd_data(score_rd_data),
      .wr_en  (beat_rsp),
      .wr_addr(score_wr_ptr_reg),
      .wr_data(smx_rsp_data)
  );

  wire       max_valid;
  wire [7:0] max_value;

  smn_softmax_max u_max (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .in_valid (beat_rsp),
      .in_first (rsp_beat_reg == {BEAT_W{1'b0}}),
      .in_last  (rsp_beat_reg == last_beat_reg),
      .in_data  (smx_rsp_data),
      .in_keys  (valid_keys_reg[rsp_beat_reg*`SMN_BEAT_BYTES+:`SMN_BEAT_BYTES]),
      .out_valid(max_valid),
      .out_max  (max_value),
      .busy     (max_busy)
  );

  // row maxima, one per row credit taken at its first read
  wire               max_avail;
  wire [        7:0] max_head;
  wire [MAX_PTR_W:0] max_fill;
  wire               max_pop;

  smn_fifo #(
      .WIDTH(8),
      .DEPTH(MAX_DEPTH)
  ) u_max_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (max_valid),
      .in_ready (max_room),
      .in_data  (max_value),
      .out_valid(max_avail),
      .out_ready(max_pop),
      .out_data (max_head),
      .count    (max_fill)
  );

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      max_rows_reg <= {(MAX_PTR_W + 1) {1'b0}};
    end else begin
      max_rows_reg <= max_rows_reg + {{MAX_PTR_W{1'b0}}, read_pick && (rd_beat_reg == {BEAT_W{1'b0}})} -
                      {{MAX_PTR_W{1'b0}}, max_pop};
    end
  end

  // exponential and sum pass
  reg  [RING_CNT_W-1:0] exp_count_reg;
  reg  [ RECIP_PTR_W:0] recip_rows_reg;
  wire                  exp_wr_en;
  wire [RING_PTR_W-1:0] exp_wr_addr;
  wire [        DW-1:0] exp_wr_data;
  wire                  exp_rd_en;
  wire [RING_PTR_W-1:0] exp_rd_addr;
  wire [        DW-1:0] exp_rd_data;
  wire                  sum_valid;
  wire [     SUM_W-1:0] sum;

  smn_softmax_exp u_exp (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .exp_table    (table_reg),
      .valid_keys   (valid_keys_reg),
      .last_beat    (last_beat_reg),
      .max_avail    (max_avail),
      .max_value    (max_head),
      .max_pop      (max_pop),
      .row_room     (recip_rows_reg != RECIP_DEPTH[RECIP_PTR_W:0]),
      .beat_room    (exp_count_reg != RING_DEPTH[RING_CNT_W-1:0]),
      .score_rd_en  (score_rd_en),
      .score_rd_addr(score_rd_addr),
      .score_rd_data(score_rd_data),
      .exp_wr_en    (exp_wr_en),
      .exp_wr_addr  (exp_wr_addr),
      .exp_wr_data  (exp_wr_data),
      .sum_valid    (sum_valid),
      .sum          (sum),
      .busy         (exp_busy)
  );

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      score_count_reg <= {RING_CNT_W{1'b0}};
      exp_count_reg   <= {RING_CNT_W{1'b0}};
    end else begin
      score_count_reg <= score_count_reg + {{(RING_CNT_W - 1) {1'b0}}, read_pick} -
                         {{(RING_CNT_W - 1) {1'b0}}, score_rd_en};
      exp_count_reg <= exp_count_reg + {{(RING_CNT_W - 1) {1'b0}}, score_rd_en} -
                       {{(RING_CNT_W - 1) {1'b0}}, exp_rd_en};
    end
  end

  smn_ram_1r1w #(
      .WIDTH(DW),
      .DEPTH(RING_DEPTH)
  ) u_exp_ram (
      .clk    (clk),
      .rd_en  (exp_rd_en),
      .rd_addr(exp_rd_addr),
      .rd_data(exp_rd_data),
      .wr_en  (exp_wr_en),
      .wr_addr(exp_wr_addr),
      .wr_data(exp_wr_data)
  );

  // reciprocals
  wire               recip_valid;
  wire [RECIP_W-1:0] recip_value;
  wire               recip_pop;

  smn_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (sum_valid),
      .in_sum   (sum),
      .out_valid(recip_valid),
      .out_recip(recip_value)
  );

  wire                 recip_avail;
  wire [  RECIP_W-1:0] recip_head;
  wire [RECIP_PTR_W:0] recip_fill;

  smn_fifo #(
      .WIDTH(RECIP_W),
      .DEPTH(RECIP_DEPTH)
  ) u_recip_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (recip_valid),
      .in_ready (recip_room),
      .in_data  (recip_value),
      .out_valid(recip_avail),
      .out_ready(recip_pop),
      .out_data (recip_head),
      .count    (recip_fill)
  );

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      recip_rows_reg <= {(RECIP_PTR_W + 1) {1'b0}};
    end else begin
      recip_rows_reg <= recip_rows_reg + {{RECIP_PTR_W{1'b0}}, max_pop} -
                        {{RECIP_PTR_W{1'b0}}, recip_pop};
    end
  end

  // normalize pass
  reg  [OUT_PTR_W:0] out_credit_reg;
  wire               norm_valid;
  wire [     DW-1:0] norm_data;

  smn_softmax_norm u_norm (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .last_beat  (last_beat_reg),
      .recip_avail(recip_avail),
      .recip_value(recip_head),
      .recip_pop  (recip_pop),
      .beat_room  (out_credit_reg != OUT_DEPTH[OUT_PTR_W:0]),
      .exp_rd_en  (exp_rd_en),
      .exp_rd_addr(exp_rd_addr),
      .exp_rd_data(exp_rd_data),
      .out_valid  (norm_valid),
      .out_data   (norm_data),
      .busy       (norm_busy)
  );

  // output beats, a credit is taken when the beat is read from the buffer
  smn_fifo #(
      .WIDTH(DW),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (norm_valid),
      .in_ready (out_room),
      .in_data  (norm_data),
      .out_valid(write_want),
      .out_ready(write_pick),
      .out_data (out_head),
      .count    (out_fill)
  );

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_credit_reg <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      out_credit_reg <= out_credit_reg + {{OUT_PTR_W{1'b0}}, exp_rd_en} -
                        {{OUT_PTR_W{1'b0}}, write_pick};
    end
  end

endmodule
