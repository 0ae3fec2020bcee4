`include "smn_defs.vh"

module smn_layernorm_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         abort,
    input logic                         idle,
    input logic                         ln_valid,
    input logic                         ln_ready,
    input logic [     `SMN_SPAD_AW-1:0] ln_src_addr,
    input logic [     `SMN_SPAD_AW-1:0] ln_dst_addr,
    input logic [  `SMN_LN_PITCH_W-1:0] ln_src_pitch,
    input logic [  `SMN_LN_PITCH_W-1:0] ln_dst_pitch,
    input logic [       `SMN_SEQ_W-1:0] ln_rows,
    input logic [    `SMN_HIDDEN_W-1:0] ln_hidden,
    input logic [`SMN_PARAM_WORD_MSB:0] ln_gamma,
    input logic [`SMN_PARAM_WORD_MSB:0] ln_beta,
    input logic [  `SMN_LN_SHIFT_W-1:0] ln_shift,
    input logic                         ln_done,
    input logic                         lnm_req_valid,
    input logic                         lnm_req_ready,
    input logic                         lnm_req_write,
    input logic [     `SMN_SPAD_AW-1:0] lnm_req_addr,
    input logic [    2*`SMN_AXI_DW-1:0] lnm_req_wdata,
    input logic [  2*`SMN_AXI_DW/8-1:0] lnm_req_wstrb,
    input logic                         lnm_rsp_valid,
    input logic                         lnm_wack,
    input logic                         step_active_reg,
    input logic                         poison_reg,
    input logic                         params_ready,
    input logic [                  6:0] buf_free_reg,
    input logic [                  6:0] rows_flight_reg,
    input logic [                  6:0] row_fill_reg,
    input logic                         root_valid,
    input logic                         row_take,
    input logic [                  5:0] ack_count_reg,
    input logic [                  3:0] out_fill,
    input logic                         norm_start,
    input logic [                  8:0] flight_reg,
    input logic [                  8:0] dropped_reg
);

  localparam LAT = `SMN_SPAD_RD_LAT;
  localparam BUF_DEPTH = 64;
  localparam ROWS_MAX = 64;
  localparam ACKS_MAX = 32;
  localparam OUT_DEPTH = 8;
  localparam PARAM_BYTES = 16384;
  localparam PARAM_WORDS_MAX = 128;

  // step port
  step_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   ln_valid && !ln_ready |=> ln_valid && $stable(
      ln_src_addr
  ) && $stable(
      ln_dst_addr
  ) && $stable(
      ln_rows
  ) && $stable(
      ln_hidden
  ) && $stable(
      ln_shift
  ));

  step_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_valid |-> ln_hidden >= `SMN_HIDDEN_MIN && ln_hidden <= `SMN_HIDDEN_MAX &&
                                ln_hidden[5:0] == 6'd0 && ln_rows != 0 &&
                                32'(ln_rows) <= `SMN_SEQ_MAX && ln_src_addr[4:0] == 5'd0 &&
                                ln_dst_addr[4:0] == 5'd0 && ln_src_pitch[4:0] == 5'd0 &&
                                ln_dst_pitch[4:0] == 5'd0 && ln_gamma[4:0] == 5'd0 &&
                                ln_beta[4:0] == 5'd0 && ln_src_pitch >= 16'(ln_hidden) &&
                                ln_dst_pitch >= 16'(ln_hidden) &&
                                32'(ln_gamma) + 32'(ln_hidden) <= PARAM_BYTES &&
                                32'(ln_beta) + 32'(ln_hidden) <= PARAM_BYTES);

  one_step_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) ln_valid && ln_ready |-> !step_active_reg);

  // completion only for a clean step whose writes are all acknowledged
  done_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ln_done |-> !poison_reg && ack_count_reg == 0 && !step_active_reg);

  // scratchpad requests
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   lnm_req_valid && !lnm_req_ready |=> lnm_req_valid && $stable(
      lnm_req_write
  ) && $stable(
      lnm_req_addr
  ) && (!lnm_req_write || $stable(
      lnm_req_wdata
  ) && $stable(
      lnm_req_wstrb
  )));

  request_form :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lnm_req_valid |-> lnm_req_addr[2:0] == 3'd0 &&
                                     (lnm_req_addr[`SMN_SPAD_PARAM_BIT] || lnm_req_addr[4:0] == 5'd0) &&
                                     (!lnm_req_write ||
                                      (!lnm_req_addr[`SMN_SPAD_PARAM_BIT] && &lnm_req_wstrb)));

  request_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) lnm_req_valid |-> step_active_reg);

  write_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) lnm_req_valid && lnm_req_write |-> out_fill != 0);

  quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !lnm_req_valid && !ln_ready && !ln_done);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !lnm_req_valid && !ln_ready && !ln_done);

  // responses and acknowledgements
  // responses in order, each no earlier than LAT cycles after its handshake
  logic [LAT-1:0] read_sent_reg;
  logic [    9:0] read_due_reg;
  logic [    9:0] read_due;

  assign read_due = read_due_reg + 10'(read_sent_reg[LAT-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_sent_reg <= '0;
      read_due_reg  <= '0;
    end else begin
      read_sent_reg <= {read_sent_reg[LAT-2:0], lnm_req_valid && lnm_req_ready && !lnm_req_write};
      read_due_reg  <= read_due - 10'(lnm_rsp_valid);
    end
  end

  response_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n) lnm_rsp_valid |-> read_due != '0);

  reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   10'(flight_reg) >= read_due && dropped_reg <= flight_reg &&
                   32'(flight_reg) <= BUF_DEPTH + 2 * PARAM_WORDS_MAX);

  dropped_only_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_reg != '0 |-> !step_active_reg);

  ack_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n) lnm_wack |-> ack_count_reg != 0);

  acks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ack_count_reg) <= ACKS_MAX);

  // credits and queues
  buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buf_free_reg) <= BUF_DEPTH);

  rows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(rows_flight_reg) <= ROWS_MAX && row_fill_reg <= rows_flight_reg);

  row_queue_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(root_valid && !row_take && 32'(row_fill_reg) == ROWS_MAX) &&
                   !(row_take && row_fill_reg == 0));

  output_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_fill) <= OUT_DEPTH);

  lanes_after_parameters :
  assert property (@(posedge clk) disable iff (!rst_n) norm_start |-> params_ready && step_active_reg);

  idle_means_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle |-> !lnm_req_valid && flight_reg == 0 && ack_count_reg == 0);

endmodule

bind smn_layernorm smn_layernorm_chk u_layernorm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort          (abort),
    .idle           (idle),
    .ln_valid       (ln_valid),
    .ln_ready       (ln_ready),
    .ln_src_addr    (ln_src_addr),
    .ln_dst_addr    (ln_dst_addr),
    .ln_src_pitch   (ln_src_pitch),
    .ln_dst_pitch   (ln_dst_pitch),
    .ln_rows        (ln_rows),
    .ln_hidden      (ln_hidden),
    .ln_gamma       (ln_gamma),
    .ln_beta        (ln_beta),
    .ln_shift       (ln_shift),
    .ln_done        (ln_done),
    .lnm_req_valid  (lnm_req_valid),
    .lnm_req_ready  (lnm_req_ready),
    .lnm_req_write  (lnm_req_write),
    .lnm_req_addr   (lnm_req_addr),
    .lnm_req_wdata  (lnm_req_wdata),
    .lnm_req_wstrb  (lnm_req_wstrb),
    .lnm_rsp_valid  (lnm_rsp_valid),
    .lnm_wack       (lnm_wack),
    .step_active_reg(step_active_reg),
    .poison_reg     (poison_reg),
    .params_ready   (params_ready),
    .buf_free_reg   (buf_free_reg),
    .rows_flight_reg(rows_flight_reg),
    .row_fill_reg   (row_fill),
    .root_valid     (root_valid),
    .row_take       (row_take),
    .ack_count_reg  (ack_count_reg),
    .out_fill       (out_fill),
    .norm_start     (u_norm.start),
    .flight_reg     (flight_reg),
    .dropped_reg    (dropped_reg)
);
