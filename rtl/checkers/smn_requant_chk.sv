`include "smn_defs.vh"

module smn_requant_chk #(
    parameter NUM_PE    = 32,
    parameter SAT_INC_W = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       abort,
    input logic                       idle,
    input logic                       rc_valid,
    input logic                       rc_ready,
    input logic                       rc_bank,
    input logic [   `SMN_SPAD_AW-1:0] rc_dst_addr,
    input logic [                2:0] rc_dst_pitch_low,
    input logic [  `SMN_PSUM_ROW_W:0] rc_rows_valid,
    input logic [                5:0] rc_cols_valid,
    input logic [               31:0] rc_factor,
    input logic                       rc_residual,
    input logic [                2:0] rc_res_addr_low,
    input logic [                1:0] bank_full,
    input logic                       ps_rd_valid,
    input logic                       ps_rd_bank,
    input logic                       rqr_req_valid,
    input logic                       rqr_req_ready,
    input logic [   `SMN_SPAD_AW-1:0] rqr_req_addr,
    input logic                       rqr_rsp_valid,
    input logic                       rqw_req_valid,
    input logic                       rqw_req_ready,
    input logic [   `SMN_SPAD_AW-1:0] rqw_req_addr,
    input logic [  2*`SMN_AXI_DW-1:0] rqw_req_wdata,
    input logic [2*`SMN_AXI_DW/8-1:0] rqw_req_wstrb,
    input logic [      SAT_INC_W-1:0] sat_inc,
    input logic [                1:0] order_count_reg,
    input logic [                1:0] slot_busy_reg,
    input logic [                2:0] res_fill,
    input logic                       res_push,
    input logic                       res_pop,
    input logic [                3:0] out_fill_reg,
    input logic [                3:0] rows_flight_reg,
    input logic                       out_push,
    input logic [                4:0] reads_counted,
    input logic                       rqw_wack,
    input logic                       pass_done,
    input logic [                3:0] wack_wait_reg
);

  localparam RES_DEPTH = 4;
  localparam OUT_DEPTH = 8;
  localparam LAT = `SMN_SPAD_RD_LAT;

  // reads in flight at the port, and those accepted less than LAT cycles ago
  logic [4:0] rqr_out;
  logic [LAT-2:0] rqr_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rqr_out    <= '0;
      rqr_recent <= '0;
    end else begin
      rqr_out    <= rqr_out + 5'(rqr_req_valid && rqr_req_ready) - 5'(rqr_rsp_valid);
      rqr_recent <= {rqr_recent[LAT-3:0], rqr_req_valid && rqr_req_ready};
    end
  end

  // context port
  context_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   rc_valid && !rc_ready |=> rc_valid && $stable(
      rc_bank
  ) && $stable(
      rc_dst_addr
  ) && $stable(
      rc_rows_valid
  ) && $stable(
      rc_factor
  ));

  context_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rc_valid |-> rc_dst_addr[1:0] == 2'd0 && rc_rows_valid != 0 &&
                                rc_rows_valid <= `SMN_PSUM_ROWS && rc_cols_valid != 0 &&
                                32'(rc_cols_valid) <= NUM_PE);

  residual_rows_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rc_valid && rc_residual |-> rc_res_addr_low == 3'd0 && rc_dst_pitch_low == 3'd0);

  one_context_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rc_valid && rc_ready |-> !slot_busy_reg[rc_bank]);

  order_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_reg <= 2'd2);

  // partial-sum reads
  read_of_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort) ps_rd_valid |-> bank_full[ps_rd_bank]);

  // scratchpad read port
  read_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   rqr_req_valid && !rqr_req_ready |=> rqr_req_valid && $stable(
      rqr_req_addr
  ));

  read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rqr_req_valid |-> rqr_req_addr[2:0] == 3'd0);

  // every response answers the oldest read in flight, at least LAT cycles old
  response_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n) rqr_rsp_valid |-> 32'(rqr_out) > $countones(
      rqr_recent
  ));

  // reads are counted until they return, aborted or not
  reads_counted_out :
  assert property (@(posedge clk) disable iff (!rst_n) reads_counted == rqr_out && rqr_out <= 5'd16);

  idle_without_reads :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> rqr_out == 5'd0 && !rqr_req_valid);

  residual_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_fill <= RES_DEPTH && !(res_push && !res_pop && res_fill == RES_DEPTH) &&
                   !(res_pop && res_fill == 0));

  // scratchpad write port
  write_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   rqw_req_valid && !rqw_req_ready |=> rqw_req_valid && $stable(
      rqw_req_addr
  ) && $stable(
      rqw_req_wdata
  ) && $stable(
      rqw_req_wstrb
  ));

  write_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rqw_req_valid |-> rqw_req_addr[2:0] == 3'd0 && rqw_req_wstrb != '0);

  output_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rows_flight_reg + out_fill_reg <= OUT_DEPTH && !(out_push && rows_flight_reg == 0));

  // a pass completes only with the acknowledgement of its last write
  done_after_wack :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> $past(
      rst_n
  ) && ($past(
      rqw_wack
  )));

  wack_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wack_wait_reg <= 4'd8 && !(rqw_wack && wack_wait_reg == 4'd0));

  // reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rqr_req_valid && !rqw_req_valid && !rc_ready);

  // saturation count
  count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_inc) <= NUM_PE / 2);

endmodule

bind smn_requant smn_requant_chk #(
    .NUM_PE   (NUM_PE),
    .SAT_INC_W(SAT_INC_W)
) u_requant_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .idle            (idle),
    .rc_valid        (rc_valid),
    .rc_ready        (rc_ready),
    .rc_bank         (rc_bank),
    .rc_dst_addr     (rc_dst_addr),
    .rc_dst_pitch_low(rc_dst_pitch[2:0]),
    .rc_rows_valid   (rc_rows_valid),
    .rc_cols_valid   (rc_cols_valid),
    .rc_factor       (rc_factor),
    .rc_residual     (rc_residual),
    .rc_res_addr_low (rc_res_addr[2:0]),
    .bank_full       (bank_full),
    .ps_rd_valid     (ps_rd_valid),
    .ps_rd_bank      (ps_rd_bank),
    .rqr_req_valid   (rqr_req_valid),
    .rqr_req_ready   (rqr_req_ready),
    .rqr_req_addr    (rqr_req_addr),
    .rqr_rsp_valid   (rqr_rsp_valid),
    .rqw_req_valid   (rqw_req_valid),
    .rqw_req_ready   (rqw_req_ready),
    .rqw_req_addr    (rqw_req_addr),
    .rqw_req_wdata   (rqw_req_wdata),
    .rqw_req_wstrb   (rqw_req_wstrb),
    .sat_inc         (sat_inc),
    .order_count_reg (order_count_reg),
    .slot_busy_reg   (slot_busy_reg),
    .res_fill        (res_fill),
    .res_push        (res_push),
    .res_pop         (res_pop),
    .out_fill_reg    (out_fill),
    .rows_flight_reg (rows_flight_reg),
    .out_push        (out_push),
    .reads_counted   (tag_count_reg),
    .rqw_wack        (rqw_wack),
    .pass_done       (pass_done),
    .wack_wait_reg   (wack_wait)
);
