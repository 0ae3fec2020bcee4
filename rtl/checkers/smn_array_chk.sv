`include "smn_defs.vh"

module smn_array_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       abort,
    input logic                       idle,
    input logic                       busy,
    input logic                       tc_valid,
    input logic                       tc_ready,
    input logic [    `SMN_MODE_W-1:0] tc_mode,
    input logic                       tc_bank,
    input logic                       tc_first,
    input logic                       tc_last,
    input logic [   `SMN_SPAD_AW-1:0] tc_w_addr,
    input logic [               15:0] tc_w_pitch,
    input logic                       tc_bias_en,
    input logic [   `SMN_SPAD_AW-1:0] tc_bias_addr,
    input logic [   `SMN_SPAD_AW-1:0] tc_x_addr,
    input logic [               15:0] tc_x_pitch,
    input logic [  `SMN_PSUM_ROW_W:0] tc_rows,
    input logic [  `SMN_PSUM_ROW_W:0] tc_rows_valid,
    input logic [                5:0] tc_k_valid,
    input logic [                5:0] tc_n_valid,
    input logic                       tc_loaded,
    input logic [                1:0] bank_free,
    input logic                       ac_valid,
    input logic                       ac_bank,
    input logic [`SMN_PSUM_ROW_W-1:0] ac_row,
    input logic                       ac_end,
    input logic                       ac_bias_valid,
    input logic                       ac_bias_bank,
    input logic                       str_req_valid,
    input logic                       str_req_ready,
    input logic [   `SMN_SPAD_AW-1:0] str_req_addr,
    input logic [                3:0] str_req_lanes,
    input logic                       str_rsp_valid,
    input logic                       tld_req_valid,
    input logic                       tld_req_ready,
    input logic [   `SMN_SPAD_AW-1:0] tld_req_addr,
    input logic                       tld_req_wide,
    input logic [                7:0] tld_req_lanes,
    input logic                       tld_rsp_valid,
    input logic [                4:0] stream_used,
    input logic [                4:0] stream_reads,
    input logic [                4:0] loader_reads,
    input logic                       stream_waiting,
    input logic                       loader_loading
);

  localparam LAT = `SMN_SPAD_RD_LAT;
  localparam STREAM_DEPTH = LAT + 5;

  logic           accept;
  logic           str_handshake;
  logic           tld_handshake;
  logic [    4:0] str_out;
  logic [    4:0] tld_out;
  logic [LAT-2:0] str_recent;
  logic [LAT-2:0] tld_recent;
  logic [    1:0] owned;
  logic           unloaded;
  logic [    5:0] last_row;
  logic [    1:0] last_bank_free;

  assign accept = tc_valid && tc_ready;
  assign str_handshake = str_req_valid && str_req_ready;
  assign tld_handshake = tld_req_valid && tld_req_ready;

  // reads in flight, those accepted less than LAT cycles ago, and bank
  // ownership, as seen at the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      str_out        <= '0;
      tld_out        <= '0;
      str_recent     <= '0;
      tld_recent     <= '0;
      owned          <= '0;
      unloaded       <= 1'b0;
      last_row       <= '0;
      last_bank_free <= '0;
    end else begin
      last_bank_free <= bank_free;
      str_out <= str_out + 5'(str_handshake) - 5'(str_rsp_valid);
      tld_out <= tld_out + 5'(tld_handshake) - 5'(tld_rsp_valid);
      str_recent <= {str_recent[LAT-3:0], str_handshake};
      tld_recent <= {tld_recent[LAT-3:0], tld_handshake};
      if (abort) begin
        owned    <= '0;
        unloaded <= 1'b0;
      end else begin
        if (ac_bias_valid) owned[ac_bias_bank] <= 1'b1;
        if (ac_valid && ac_end) owned[ac_bank] <= 1'b0;
        if (accept && !tc_loaded) unloaded <= 1'b1;
        else if (tc_loaded && !accept) unloaded <= 1'b0;
      end
      if (ac_valid) last_row <= ac_row;
    end
  end

  // command contract
  tc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    tc_valid && !tc_ready |=> tc_valid && $stable(
      {tc_mode, tc_bank, tc_first, tc_last, tc_w_addr, tc_w_pitch, tc_bias_en, tc_bias_addr,
       tc_x_addr, tc_x_pitch, tc_rows, tc_rows_valid, tc_k_valid, tc_n_valid}
  ));

  tc_word_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> tc_w_addr[1:0] == 2'b00 && tc_w_pitch[1:0] == 2'b00 && tc_bias_addr[2:0] == 3'b000
                 && tc_x_addr[1:0] == 2'b00 && tc_x_pitch[1:0] == 2'b00);

  tc_8x4_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid && tc_mode == `SMN_MODE_8X4 |-> tc_w_addr[2] == 1'b0 && tc_x_addr[2] == 1'b0
                                             && tc_x_pitch[2] == 1'b0);

  tc_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> tc_mode == `SMN_MODE_8X4 || tc_mode == `SMN_MODE_QK || tc_mode == `SMN_MODE_AV);

  tc_rows_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> tc_rows >= `SMN_MIN_PASS_ROWS && tc_rows <=
  `SMN_PSUM_ROWS
  && tc_rows_valid <= tc_rows);

  tc_bias_first :
  assert property (@(posedge clk) disable iff (!rst_n) tc_valid && tc_bias_en |-> tc_first);

  // scratchpad requests
  str_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    str_req_valid && !str_req_ready |=> str_req_valid && $stable(
      {str_req_addr, str_req_lanes}
  ));

  tld_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    tld_req_valid && !tld_req_ready |=> tld_req_valid && $stable(
      {tld_req_addr, tld_req_wide, tld_req_lanes}
  ));

  tld_narrow_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) tld_req_valid && !tld_req_wide |-> tld_req_lanes[7:4] == 4'd0);

  str_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) str_req_valid |-> str_req_addr[2:0] == 3'b000);

  tld_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) tld_req_valid |-> tld_req_addr[2:0] == 3'b000);

  // every response answers the oldest read in flight, at least LAT cycles old
  str_latency :
  assert property (@(posedge clk) disable iff (!rst_n) str_rsp_valid |-> 32'(str_out) > $countones(
      str_recent
  ));

  tld_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tld_rsp_valid |-> 32'(tld_out) > $countones(
      tld_recent
  ));

  // the units count every read until it returns, aborted or not
  str_reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n) stream_reads == str_out);

  tld_reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n) loader_reads == tld_out);

  quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort |-> !str_req_valid && !tld_req_valid && !tc_ready);

  // buffers
  stream_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) stream_used <= STREAM_DEPTH);

  stream_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !stream_waiting);

  loader_one_tile :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !loader_loading);

  loaded_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort) tc_loaded |-> unloaded);

  // pending biases reach a bank only once it is free
  bias_into_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    ac_bias_valid |-> last_bank_free[ac_bias_bank] && !owned[ac_bias_bank]);

  rows_into_owned_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort) ac_valid |-> owned[ac_bank]);

  rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    ac_valid && ac_row != 6'd0 |-> ac_row == last_row + 6'd1);

  // idle and abort
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !ac_valid && !busy && !str_req_valid && !tld_req_valid && tc_ready == !abort
             && str_out == 5'd0 && tld_out == 5'd0);

  // reads of the aborted work keep the array busy until they return
  abort_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort [* LAT + 2] ##0 str_out == 5'd0 && tld_out == 5'd0 |-> idle);

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {idle, busy, tc_ready, tc_loaded, ac_valid, ac_bias_valid, str_req_valid, tld_req_valid}
  ));

endmodule

bind smn_array smn_array_chk u_array_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .idle          (idle),
    .busy          (busy),
    .tc_valid      (tc_valid),
    .tc_ready      (tc_ready),
    .tc_mode       (tc_mode),
    .tc_bank       (tc_bank),
    .tc_first      (tc_first),
    .tc_last       (tc_last),
    .tc_w_addr     (tc_w_addr),
    .tc_w_pitch    (tc_w_pitch),
    .tc_bias_en    (tc_bias_en),
    .tc_bias_addr  (tc_bias_addr),
    .tc_x_addr     (tc_x_addr),
    .tc_x_pitch    (tc_x_pitch),
    .tc_rows       (tc_rows),
    .tc_rows_valid (tc_rows_valid),
    .tc_k_valid    (tc_k_valid),
    .tc_n_valid    (tc_n_valid),
    .tc_loaded     (tc_loaded),
    .bank_free     (bank_free),
    .ac_valid      (ac_valid),
    .ac_bank       (ac_bank),
    .ac_row        (ac_row),
    .ac_end        (ac_end),
    .ac_bias_valid (ac_bias_valid),
    .ac_bias_bank  (ac_bias_bank),
    .str_req_valid (str_req_valid),
    .str_req_ready (str_req_ready),
    .str_req_addr  (str_req_addr),
    .str_req_lanes (str_req_lanes),
    .str_rsp_valid (str_rsp_valid),
    .tld_req_valid (tld_req_valid),
    .tld_req_ready (tld_req_ready),
    .tld_req_addr  (tld_req_addr),
    .tld_req_wide  (tld_req_wide),
    .tld_req_lanes (tld_req_lanes),
    .tld_rsp_valid (tld_rsp_valid),
    .stream_used   (u_stream.used_reg),
    .stream_reads  (u_stream.tag_count_reg),
    .loader_reads  (u_loader.flight_count_reg),
    .stream_waiting(u_stream.wait_valid_reg),
    .loader_loading(u_loader.loading_reg)
);
