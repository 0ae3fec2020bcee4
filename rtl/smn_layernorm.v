`include "smn_defs.vh"

module smn_layernorm (
    input  wire                         clk,
    input  wire                         rst_n,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire                         abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                         idle,
    input  wire                         ln_valid,
    output wire                         ln_ready,
    input  wire [     `SMN_SPAD_AW-1:0] ln_src_addr,
    input  wire [     `SMN_SPAD_AW-1:0] ln_dst_addr,
    input  wire [  `SMN_LN_PITCH_W-1:0] ln_src_pitch,
    input  wire [  `SMN_LN_PITCH_W-1:0] ln_dst_pitch,
    input  wire [       `SMN_SEQ_W-1:0] ln_rows,
    // the hidden size is a multiple of 64
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `SMN_HIDDEN_W-1:0] ln_hidden,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`SMN_PARAM_WORD_MSB:0] ln_gamma,
    input  wire [`SMN_PARAM_WORD_MSB:0] ln_beta,
    input  wire [  `SMN_LN_SHIFT_W-1:0] ln_shift,
    output wire                         ln_done,
    output wire                         lnm_req_valid,
    input  wire                         lnm_req_ready,
    output wire                         lnm_req_write,
    output wire [     `SMN_SPAD_AW-1:0] lnm_req_addr,
    output wire [    2*`SMN_AXI_DW-1:0] lnm_req_wdata,
    output wire [  2*`SMN_AXI_DW/8-1:0] lnm_req_wstrb,
    input  wire                         lnm_rsp_valid,
    input  wire [    2*`SMN_AXI_DW-1:0] lnm_rsp_data,
    input  wire                         lnm_rsp_poison,
    input  wire                         lnm_wack
);

  localparam SAW = `SMN_SPAD_AW;
  localparam PITCH_W = `SMN_LN_PITCH_W;
  localparam ROWS_W = `SMN_SEQ_W;
  localparam CHUNK_W = `SMN_LN_CHUNK_W;
  localparam OFFSET_W = `SMN_PARAM_WORD_MSB + 1;
  localparam SHIFT_W = `SMN_LN_SHIFT_W;
  localparam SUM_W = `SMN_LN_SUM_W;
  localparam VAR_W = `SMN_LN_VAR_W;
  localparam ROOT_W = `SMN_LN_ROOT_W;
  localparam CHUNK_BITS = 2 * `SMN_AXI_DW;
  localparam HALF_W = `SMN_AXI_DW;
  localparam STRB_W = CHUNK_BITS / 8;
  localparam WORD_W = `SMN_SPAD_WORD_W;

  // row buffer of 64 chunks of 64 bytes, four rows of 1,024 elements
  localparam BUF_DEPTH = 64;
  localparam BUF_PTR_W = 6;

  // rows from their first read until their last chunk enters the lanes
  localparam ROWS_MAX = 64;
  localparam ROW_PTR_W = 6;
  // r stays below 2^31 because V is never 1, so the queue leaves out
  // its top bit
  localparam ROW_ENTRY_W = ROOT_W - 1 + SUM_W;

  // parameter words, four of gamma then four of beta per half chunk
  localparam PARAM_W = 9;
  localparam ENTRY_W = 5;
  localparam PARAM_DEPTH = 32;

  // writes waiting for their acknowledgement
  localparam ACKS_MAX = 32;
  localparam ACK_W = 6;

  // step
  reg                step_active_reg;
  reg                poison_reg;
  reg [     SAW-1:0] rd_base_reg;
  reg [     SAW-1:0] wr_base_reg;
  reg [ PITCH_W-1:0] src_pitch_reg;
  reg [ PITCH_W-1:0] dst_pitch_reg;
  reg [  ROWS_W-1:0] rows_reg;
  reg [ CHUNK_W-1:0] chunks_reg;
  reg [OFFSET_W-1:0] gamma_reg;
  reg [OFFSET_W-1:0] beta_reg;
  reg [ SHIFT_W-1:0] shift_reg;
  reg                done_reg;

  assign ln_ready = rst_n && !abort && !step_active_reg;

  wire step_take = ln_valid && ln_ready;

  always @(posedge clk) begin
    if (step_take) begin
      src_pitch_reg <= ln_src_pitch;
      dst_pitch_reg <= ln_dst_pitch;
      rows_reg      <= ln_rows;
      chunks_reg    <= ln_hidden[CHUNK_W+5:6];
      gamma_reg     <= ln_gamma;
      beta_reg      <= ln_beta;
      shift_reg     <= ln_shift;
    end
  end

  // request selection
  reg req_valid_reg;
  reg req_write_reg;
  reg [SAW-1:0] req_addr_reg;
  reg last_write_reg;

  reg [PARAM_W-1:0] param_sent_reg;
  reg [PARAM_W-1:0] param_rcvd_reg;
  reg [ROWS_W-1:0] rd_row_reg;
  reg [CHUNK_W-1:0] rd_chunk_reg;
  reg [ROWS_W-1:0] wr_row_reg;
  reg [CHUNK_W-1:0] wr_chunk_reg;
  reg [BUF_PTR_W:0] buf_free_reg;
  reg [ROW_PTR_W:0] rows_flight_reg;
  reg [ACK_W-1:0] ack_count_reg;

  wire req_fire = lnm_req_valid && lnm_req_ready;
  wire req_free = !req_valid_reg || lnm_req_ready;
  wire write_fire = req_fire && req_write_reg;
  wire write_held = req_valid_reg && req_write_reg;
  wire [3:0] out_fill;
  wire chunk_free;
  wire row_take;

  wire [PARAM_W-1:0] param_total = {chunks_reg, 4'd0};
  wire params_sent = param_sent_reg == param_total;
  wire params_ready = param_rcvd_reg == param_total;
  wire rd_chunk_last = rd_chunk_reg == chunks_reg - 1'b1;
  wire wr_chunk_last = wr_chunk_reg == chunks_reg - 1'b1;

  wire param_want = step_active_reg && !params_sent;
  wire read_want = step_active_reg && params_sent && (rd_row_reg != rows_reg) &&
                   (buf_free_reg != {(BUF_PTR_W + 1) {1'b0}}) &&
                   ((rd_chunk_reg != {CHUNK_W{1'b0}}) || (rows_flight_reg < ROWS_MAX[ROW_PTR_W:0]));
  wire write_want = step_active_reg && ({1'b0, out_fill} > {4'd0, write_held}) &&
                    ({1'b0, ack_count_reg} + {{ACK_W{1'b0}}, write_held} < ACKS_MAX);

  // reads and writes alternate when both wait, which keeps the port busy
  wire send_param = req_free && !abort && param_want;
  wire send_write = req_free && !abort && !param_want && write_want &&
                    (!read_want || !last_write_reg);
  wire send_read = req_free && !abort && !param_want && read_want && !send_write;

  // offset of parameter word n: {n[7:3], n[1:0]} words of eight bytes
  wire [OFFSET_W-1:0] param_base = param_sent_reg[2] ? beta_reg : gamma_reg;
  wire [OFFSET_W-1:0] param_offset = param_base +
                                     {{(OFFSET_W - 10) {1'b0}}, param_sent_reg[7:3],
                                      param_sent_reg[1:0], 3'd0};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      req_valid_reg  <= 1'b0;
      last_write_reg <= 1'b0;
    end else if (req_free) begin
      req_valid_reg <= send_param || send_write || send_read;
      if (send_write || send_read) begin
        last_write_reg <= send_write;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_write_reg <= 1'b0;
    end else if (send_param) begin
      req_addr_reg  <= {1'b1, {(SAW - 1 - OFFSET_W) {1'b0}}, param_offset};
      req_write_reg <= 1'b0;
    end else if (send_write) begin
      req_addr_reg  <= wr_base_reg + {{(SAW - CHUNK_W - 6) {1'b0}}, wr_chunk_reg, 6'd0};
      req_write_reg <= 1'b1;
    end else if (send_read) begin
      req_addr_reg  <= rd_base_reg + {{(SAW - CHUNK_W - 6) {1'b0}}, rd_chunk_reg, 6'd0};
      req_write_reg <= 1'b0;
    end
  end

  // step progress
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      step_active_reg <= 1'b0;
      done_reg        <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (step_take) begin
        step_active_reg <= 1'b1;
      end else if (step_active_reg && (wr_row_reg == rows_reg) && !req_valid_reg &&
                   (ack_count_reg == {ACK_W{1'b0}}) && !poison_reg) begin
        step_active_reg <= 1'b0;
        done_reg        <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || step_take) begin
      param_sent_reg <= {PARAM_W{1'b0}};
      rd_row_reg     <= {ROWS_W{1'b0}};
      rd_chunk_reg   <= {CHUNK_W{1'b0}};
      rd_base_reg    <= ln_src_addr;
      wr_row_reg     <= {ROWS_W{1'b0}};
      wr_chunk_reg   <= {CHUNK_W{1'b0}};
      wr_base_reg    <= ln_dst_addr;
    end else begin
      if (send_param) begin
        param_sent_reg <= param_sent_reg + 1'b1;
      end
      if (send_read) begin
        rd_chunk_reg <= rd_chunk_last ? {CHUNK_W{1'b0}} : rd_chunk_reg + 1'b1;
        if (rd_chunk_last) begin
          rd_row_reg  <= rd_row_reg + 1'b1;
          rd_base_reg <= rd_base_reg + {{(SAW - PITCH_W) {1'b0}}, src_pitch_reg};
        end
      end
      if (send_write) begin
        wr_chunk_reg <= wr_chunk_last ? {CHUNK_W{1'b0}} : wr_chunk_reg + 1'b1;
        if (wr_chunk_last) begin
          wr_row_reg  <= wr_row_reg + 1'b1;
          wr_base_reg <= wr_base_reg + {{(SAW - PITCH_W) {1'b0}}, dst_pitch_reg};
        end
      end
    end
  end

  // credits of the row buffer and the row queue
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      buf_free_reg    <= BUF_DEPTH[BUF_PTR_W:0];
      rows_flight_reg <= {(ROW_PTR_W + 1) {1'b0}};
    end else begin
      buf_free_reg <= buf_free_reg - {{BUF_PTR_W{1'b0}}, send_read} +
                      {{BUF_PTR_W{1'b0}}, chunk_free};
      rows_flight_reg <= rows_flight_reg +
                         {{ROW_PTR_W{1'b0}}, send_read && (rd_chunk_reg == {CHUNK_W{1'b0}})} -
                         {{ROW_PTR_W{1'b0}}, row_take};
    end
  end

  // acknowledgements of writes accepted before an abort still arrive
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_count_reg <= {ACK_W{1'b0}};
    end else begin
      ack_count_reg <= ack_count_reg + {{(ACK_W - 1) {1'b0}}, write_fire} -
                       {{(ACK_W - 1) {1'b0}}, lnm_wack};
    end
  end

  // Responses come back in request order with no bound on their latency, so
  // they are matched by count. The reads in flight at an abort are marked
  // dropped and their data is thrown away as it returns, and only reset
  // clears the counts. At most every parameter word of a step and a full
  // row buffer are in flight.
  localparam FLIGHT_W = 9;

  reg  [FLIGHT_W-1:0] flight_reg;
  reg  [FLIGHT_W-1:0] dropped_reg;

  wire                read_fire = req_fire && !req_write_reg;
  wire [FLIGHT_W-1:0] flight_kept = flight_reg - {{(FLIGHT_W - 1) {1'b0}}, lnm_rsp_valid};
  wire [FLIGHT_W-1:0] flight_added = flight_reg + {{(FLIGHT_W - 1) {1'b0}}, !lnm_rsp_valid};
  wire                dropping = abort || (dropped_reg != {FLIGHT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg  <= {FLIGHT_W{1'b0}};
      dropped_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= read_fire ? flight_added : flight_kept;
      // no request is presented during an abort
      if (abort) begin
        dropped_reg <= flight_kept;
      end else if (lnm_rsp_valid && dropping) begin
        dropped_reg <= dropped_reg - 1'b1;
      end
    end
  end

  // the parameter words come first, then the chunks of each row
  reg  [CHUNK_W-1:0] rsp_chunk_reg;

  wire               rsp_kept = lnm_rsp_valid && !dropping;
  wire               row_rsp = rsp_kept && params_ready;
  wire               param_rsp = rsp_kept && !params_ready;
  wire               rsp_chunk_last = rsp_chunk_reg == chunks_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || abort || step_take) begin
      rsp_chunk_reg <= {CHUNK_W{1'b0}};
    end else if (row_rsp) begin
      rsp_chunk_reg <= rsp_chunk_last ? {CHUNK_W{1'b0}} : rsp_chunk_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || step_take) begin
      poison_reg <= 1'b0;
    end else if (rsp_kept && lnm_rsp_poison) begin
      poison_reg <= 1'b1;
    end
  end

  // gamma and beta, gathered into half chunks of 32 elements
  reg  [3*WORD_W-1:0] param_stage_reg;
  wire [  HALF_W-1:0] param_entry = {lnm_rsp_data[WORD_W-1:0], param_stage_reg};
  wire                gamma_wr = param_rsp && (param_rcvd_reg[2:0] == 3'd3);
  wire                beta_wr = param_rsp && (param_rcvd_reg[2:0] == 3'd7);

  always @(posedge clk) begin
    if (!rst_n || abort || step_take) begin
      param_rcvd_reg <= {PARAM_W{1'b0}};
    end else if (param_rsp) begin
      param_rcvd_reg <= param_rcvd_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (param_rsp) begin
      param_stage_reg[param_rcvd_reg[1:0]*WORD_W+:WORD_W] <= lnm_rsp_data[WORD_W-1:0];
    end
  end

  wire               gamma_rd_en;
  wire [ENTRY_W-1:0] gamma_rd_addr;
  wire [ HALF_W-1:0] gamma_rd_data;
  wire               beta_rd_en;
  wire [ENTRY_W-1:0] beta_rd_addr;
  wire [ HALF_W-1:0] beta_rd_data;

  smn_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(PARAM_DEPTH)
  ) u_gamma (
      .clk    (clk),
      .rd_en  (gamma_rd_en),
      .rd_addr(gamma_rd_addr),
      .rd_data(gamma_rd_data),
      .wr_en  (gamma_wr),
      .wr_addr(param_rcvd_reg[ENTRY_W+2:3]),
      .wr_data(param_entry)
  );

  smn_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(PARAM_DEPTH)
  ) u_beta (
      .clk    (clk),
      .rd_en  (beta_rd_en),
      .rd_addr(beta_rd_addr),
      .rd_data(beta_rd_data),
      .wr_en  (beta_wr),
      .wr_addr(param_rcvd_reg[ENTRY_W+2:3]),
      .wr_data(param_entry)
  );

  // row buffer, written in read order and freed chunk by chunk
  reg  [ BUF_PTR_W-1:0] buf_wr_ptr_reg;
  wire                  buf_rd_en;
  wire [ BUF_PTR_W-1:0] buf_rd_addr;
  wire [CHUNK_BITS-1:0] buf_rd_data;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      buf_wr_ptr_reg <= {BUF_PTR_W{1'b0}};
    end else if (row_rsp) begin
      buf_wr_ptr_reg <= buf_wr_ptr_reg + 1'b1;
    end
  end

  smn_ram_1r1w #(
      .WIDTH(CHUNK_BITS),
      .DEPTH(BUF_DEPTH)
  ) u_rows (
      .clk    (clk),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .wr_en  (row_rsp),
      .wr_addr(buf_wr_ptr_reg),
      .wr_data(lnm_rsp_data)
  );

  // row sums, variance and inverse square root
  wire             stats_valid;
  wire [SUM_W-1:0] stats_sum;
  wire [VAR_W-1:0] stats_var;

  smn_layernorm_stats u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (abort),
      .row_chunks(chunks_reg),
      .in_valid  (row_rsp),
      .in_last   (rsp_chunk_last),
      .in_data   (lnm_rsp_data),
      .out_valid (stats_valid),
      .out_sum   (stats_sum),
      .out_var   (stats_var)
  );

  wire              root_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROOT_W-1:0] root_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ SUM_W-1:0] root_sum;

  smn_isqrt #(
      .TAG_W       (SUM_W),
      .LOW_FROM_TAG(1)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (stats_valid),
      .in_value (stats_var),
      .in_tag   (stats_sum),
      .out_valid(root_valid),
      .out_root (root_value),
      .out_tag  (root_sum)
  );

  // row queue, one entry per row whose r is known
  wire                   row_valid;
  wire [ROW_ENTRY_W-1:0] row_head;
  wire [    ROW_PTR_W:0] row_fill;
  // the rows in flight are bounded by the queue depth, so it never fills
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   row_room;
  /* verilator lint_on UNUSEDSIGNAL */

  smn_fifo #(
      .WIDTH(ROW_ENTRY_W),
      .DEPTH(ROWS_MAX)
  ) u_row_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (root_valid),
      .in_ready (row_room),
      .in_data  ({root_value[ROOT_W-2:0], root_sum}),
      .out_valid(row_valid),
      .out_ready(row_take),
      .out_data (row_head),
      .count    (row_fill)
  );

  // normalization lanes and output buffer
  wire                  norm_busy;
  wire [CHUNK_BITS-1:0] out_data;

  smn_layernorm_norm u_norm (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .enable       (step_active_reg && params_ready),
      .row_chunks   (chunks_reg),
      .shift        (shift_reg),
      .row_valid    (row_valid),
      .row_sum      (row_head[SUM_W-1:0]),
      .row_root     (row_head[ROW_ENTRY_W-1:SUM_W]),
      .row_take     (row_take),
      .chunk_free   (chunk_free),
      .buf_rd_en    (buf_rd_en),
      .buf_rd_addr  (buf_rd_addr),
      .buf_rd_data  (buf_rd_data),
      .gamma_rd_en  (gamma_rd_en),
      .gamma_rd_addr(gamma_rd_addr),
      .gamma_rd_data(gamma_rd_data),
      .beta_rd_en   (beta_rd_en),
      .beta_rd_addr (beta_rd_addr),
      .beta_rd_data (beta_rd_data),
      .busy         (norm_busy),
      .out_fill     (out_fill),
      .out_data     (out_data),
      .out_pop      (write_fire)
  );

  // port
  assign lnm_req_valid = rst_n && !abort && req_valid_reg;
  assign lnm_req_write = req_write_reg;
  assign lnm_req_addr = req_addr_reg;
  assign lnm_req_wdata = out_data;
  assign lnm_req_wstrb = {STRB_W{1'b1}};
  assign ln_done = rst_n && !abort && done_reg;

  assign idle = !step_active_reg && !req_valid_reg && (flight_reg == {FLIGHT_W{1'b0}}) &&
                (ack_count_reg == {ACK_W{1'b0}}) && !norm_busy && !done_reg;

endmodule
