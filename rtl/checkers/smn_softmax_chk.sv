`include "smn_defs.vh"

module smn_softmax_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     abort,
    input logic                     idle,
    input logic                     sx_valid,
    input logic                     sx_ready,
    input logic [ `SMN_SPAD_AW-1:0] sx_src_addr,
    input logic [ `SMN_SPAD_AW-1:0] sx_dst_addr,
    input logic [             15:0] sx_src_pitch,
    input logic [             15:0] sx_dst_pitch,
    input logic [   `SMN_SEQ_W-1:0] sx_rows,
    input logic [   `SMN_SEQ_W-1:0] sx_keys,
    input logic                     sx_done,
    input logic                     smx_req_valid,
    input logic                     smx_req_ready,
    input logic                     smx_req_write,
    input logic [ `SMN_SPAD_AW-1:0] smx_req_addr,
    input logic [  `SMN_AXI_DW-1:0] smx_req_wdata,
    input logic [`SMN_AXI_DW/8-1:0] smx_req_wstrb,
    input logic                     smx_rsp_valid,
    input logic                     smx_wack,
    input logic [              1:0] state_reg,
    input logic                     poisoned_reg,
    input logic [              6:0] flight_reg,
    input logic [              6:0] dropped_reg,
    input logic [             13:0] wack_count_reg,
    input logic [              5:0] table_rcvd_reg,
    input logic [              6:0] score_count_reg,
    input logic [              6:0] exp_count_reg,
    input logic                     score_rd_en,
    input logic                     exp_rd_en,
    input logic [              3:0] max_fill_reg,
    input logic [              3:0] max_rows_reg,
    input logic                     max_valid,
    input logic                     max_pop,
    input logic [              4:0] recip_fill_reg,
    input logic [              4:0] recip_rows_reg,
    input logic                     recip_valid,
    input logic                     recip_pop,
    input logic [              3:0] out_fill_reg,
    input logic [              3:0] out_credit_reg,
    input logic                     norm_valid,
    input logic                     write_pick
);

  localparam LAT = `SMN_SPAD_RD_LAT;
  localparam RING_DEPTH = 64;
  localparam MAX_DEPTH = 8;
  localparam RECIP_DEPTH = 16;
  localparam OUT_DEPTH = 8;
  localparam TABLE_WORDS = 32;

  // step port
  step_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   sx_valid && !sx_ready |=> sx_valid && $stable(
      sx_src_addr
  ) && $stable(
      sx_dst_addr
  ) && $stable(
      sx_src_pitch
  ) && $stable(
      sx_dst_pitch
  ) && $stable(
      sx_rows
  ) && $stable(
      sx_keys
  ));

  step_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sx_valid |-> sx_keys >= `SMN_SEQ_MIN && sx_keys <= `SMN_SEQ_MAX && sx_rows != 0 &&
                                sx_rows <= `SMN_SEQ_MAX && sx_src_addr[4:0] == 5'd0 &&
                                sx_dst_addr[4:0] == 5'd0 && sx_src_pitch[4:0] == 5'd0 &&
                                sx_dst_pitch[4:0] == 5'd0 && 16'(sx_keys) <= sx_src_pitch &&
                                16'(sx_keys) <= sx_dst_pitch);

  step_taken_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sx_valid && sx_ready |-> idle && state_reg == 2'd0);

  // one done for every step taken, none for a poisoned one
  logic step_open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      step_open_reg <= 1'b0;
    end else if (sx_valid && sx_ready) begin
      step_open_reg <= 1'b1;
    end else if (sx_done) begin
      step_open_reg <= 1'b0;
    end
  end

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n) sx_done |-> step_open_reg && !abort);

  done_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sx_done |-> !poisoned_reg && wack_count_reg == '0);

  // scratchpad requests
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   smx_req_valid && !smx_req_ready |=> smx_req_valid && $stable(
      smx_req_write
  ) && $stable(
      smx_req_addr
  ) && $stable(
      smx_req_wdata
  ) && $stable(
      smx_req_wstrb
  ));

  row_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smx_req_valid && !smx_req_addr[`SMN_SPAD_PARAM_BIT] |-> smx_req_addr[4:0] == 5'd0);

  table_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smx_req_valid && smx_req_addr[`SMN_SPAD_PARAM_BIT] |->
                   !smx_req_write && smx_req_addr[19:8] == 12'h001 && smx_req_addr[2:0] == 3'd0);

  write_has_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smx_req_valid && smx_req_write |-> smx_req_wstrb != '0);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !smx_req_valid && !sx_ready && !sx_done);

  quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !smx_req_valid && !sx_ready);

  idle_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !smx_req_valid && flight_reg == '0);

  // responses in order, each no earlier than LAT cycles after its handshake
  logic [LAT-1:0] read_sent_reg;
  logic [    7:0] read_due_reg;
  logic [    7:0] read_due;

  assign read_due = read_due_reg + 8'(read_sent_reg[LAT-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_sent_reg <= '0;
      read_due_reg  <= '0;
    end else begin
      read_sent_reg <= {read_sent_reg[LAT-2:0], smx_req_valid && smx_req_ready && !smx_req_write};
      read_due_reg  <= read_due - 8'(smx_rsp_valid);
    end
  end

  response_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n) smx_rsp_valid |-> read_due != '0);

  reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   8'(flight_reg) >= read_due && dropped_reg <= flight_reg &&
                   32'(flight_reg) <= RING_DEPTH + TABLE_WORDS);

  dropped_only_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_reg != '0 |-> state_reg == 2'd0);

  wack_of_a_write :
  assert property (@(posedge clk) disable iff (!rst_n) smx_wack |-> wack_count_reg != '0);

  // row buffers and queues between the passes
  score_ring_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   score_count_reg <= RING_DEPTH && !(score_rd_en && score_count_reg == '0));

  exp_ring_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exp_count_reg <= RING_DEPTH && !(exp_rd_en && exp_count_reg == '0));

  max_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   max_rows_reg <= MAX_DEPTH && max_fill_reg <= max_rows_reg &&
                   !(max_pop && max_fill_reg == '0) &&
                   !(max_valid && !max_pop && max_fill_reg == MAX_DEPTH));

  recip_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   recip_rows_reg <= RECIP_DEPTH && recip_fill_reg <= recip_rows_reg &&
                   !(recip_pop && recip_fill_reg == '0) &&
                   !(recip_valid && !recip_pop && recip_fill_reg == RECIP_DEPTH));

  out_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_credit_reg <= OUT_DEPTH && out_fill_reg <= out_credit_reg &&
                   !(write_pick && out_fill_reg == '0) &&
                   !(norm_valid && !write_pick && out_fill_reg == OUT_DEPTH));

  table_before_rows :
  assert property (@(posedge clk) disable iff (!rst_n || abort) max_pop |-> table_rcvd_reg == TABLE_WORDS);

endmodule

bind smn_softmax smn_softmax_chk u_softmax_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort          (abort),
    .idle           (idle),
    .sx_valid       (sx_valid),
    .sx_ready       (sx_ready),
    .sx_src_addr    (sx_src_addr),
    .sx_dst_addr    (sx_dst_addr),
    .sx_src_pitch   (sx_src_pitch),
    .sx_dst_pitch   (sx_dst_pitch),
    .sx_rows        (sx_rows),
    .sx_keys        (sx_keys),
    .sx_done        (sx_done),
    .smx_req_valid  (smx_req_valid),
    .smx_req_ready  (smx_req_ready),
    .smx_req_write  (smx_req_write),
    .smx_req_addr   (smx_req_addr),
    .smx_req_wdata  (smx_req_wdata),
    .smx_req_wstrb  (smx_req_wstrb),
    .smx_rsp_valid  (smx_rsp_valid),
    .smx_wack       (smx_wack),
    .state_reg      (state_reg),
    .poisoned_reg   (poisoned_reg),
    .flight_reg     (flight_reg),
    .dropped_reg    (dropped_reg),
    .wack_count_reg (wack_count_reg),
    .table_rcvd_reg (table_rcvd_reg),
    .score_count_reg(score_count_reg),
    .exp_count_reg  (exp_count_reg),
    .score_rd_en    (score_rd_en),
    .exp_rd_en      (exp_rd_en),
    .max_fill_reg   (max_fill),
    .max_rows_reg   (max_rows_reg),
    .max_valid      (max_valid),
    .max_pop        (max_pop),
    .recip_fill_reg (recip_fill),
    .recip_rows_reg (recip_rows_reg),
    .recip_valid    (recip_valid),
    .recip_pop      (recip_pop),
    .out_fill_reg   (out_fill),
    .out_credit_reg (out_credit_reg),
    .norm_valid     (norm_valid),
    .write_pick     (write_pick)
);
