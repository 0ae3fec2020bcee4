`include "smn_defs.vh"

module smn_cmdq_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       engine_rst_n,
    input wire                       cfg_enable,
    input wire                       sweep_done,
    input wire                       engine_halted,
    input wire                       engine_resetting,
    input wire                       abort,
    input wire [`SMN_RING_IDX_W-1:0] cfg_ring_size,
    input wire [`SMN_RING_IDX_W-1:0] ring_tail,
    input wire                       ring_reset,
    input wire [`SMN_RING_IDX_W-1:0] ring_head,
    input wire                       ring_advance,
    input wire                       fetch_req_valid,
    input wire                       fetch_req_ready,
    input wire [    `SMN_AXI_AW-1:0] fetch_req_addr,
    input wire [                3:0] fetch_req_beats,
    input wire                       fetch_rsp_valid,
    input wire                       job_start,
    input wire                       job_active,
    input wire                       retire_valid,
    input wire                       retire_done,
    input wire                       rec_valid,
    input wire                       rec_ready,
    input wire [    `SMN_AXI_AW-1:0] rec_addr,
    input wire [    `SMN_AXI_DW-1:0] rec_data,
    input wire                       rec_done,
    input wire                       idle,
    input wire                       ev_valid,
    input wire [    `SMN_CODE_W-1:0] ev_code,
    input wire [    `SMN_AXI_AW-1:0] ev_addr,
    input wire                       ev_ready,
    input wire [                3:0] state_reg
);

  localparam [3:0] ST_DESC_WAIT = 4'd2;
  localparam [3:0] ST_MASK_WAIT = 4'd5;
  localparam [3:0] ST_REC_WAIT = 4'd12;

  wire engine_in_reset = !rst_n || !engine_rst_n;

  // request ports hold their requests, except that an abort withdraws a
  // fetch request and an engine reset a record request
  fetch_held :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      fetch_req_valid && !fetch_req_ready && !abort |=>
      fetch_req_valid && $stable(
      fetch_req_addr
  ) && $stable(
      fetch_req_beats
  ));
  fetch_withdrawn :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      fetch_req_valid && !fetch_req_ready && abort |=> !fetch_req_valid);
  record_held :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      rec_valid && !rec_ready && !engine_resetting |=> rec_valid && $stable(
      rec_addr
  ) && $stable(
      rec_data
  ));
  record_withdrawn :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      rec_valid && !rec_ready && engine_resetting |=> !rec_valid && retire_done);
  no_request_in_reset :
  assert property (@(posedge clk) engine_in_reset |=> !fetch_req_valid && !rec_valid && !job_active);

  // responses only arrive for outstanding requests
  fetch_response_expected :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      fetch_rsp_valid |-> state_reg == ST_DESC_WAIT || state_reg == ST_MASK_WAIT);
  record_response_expected :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      rec_done |-> state_reg == ST_REC_WAIT);

  // a job is accepted only under the fetch rules
  accept_rules :
  assert property (@(posedge clk) disable iff (engine_in_reset) $past(
      rst_n && engine_rst_n
  ) && $rose(
      job_active
  ) |-> $past(
      cfg_enable && sweep_done && !engine_halted && !engine_resetting && ring_head != ring_tail
  ));
  start_inside_job :
  assert property (@(posedge clk) disable iff (engine_in_reset) job_start |-> job_active);
  retire_when_settled :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      retire_valid |-> job_active && idle);
  active_ends_with_retire :
  assert property (@(posedge clk) disable iff (engine_in_reset) $past(
      rst_n && engine_rst_n
  ) && $fell(
      job_active
  ) |-> retire_done);
  retire_ends_active :
  assert property (@(posedge clk) disable iff (engine_in_reset) retire_done |-> $past(
      rst_n && engine_rst_n
  ) && (!job_active && $past(
      job_active
  )));

  // an abort stops the fetch before the job starts
  no_start_under_abort :
  assert property (@(posedge clk) disable iff (engine_in_reset) job_start |-> !abort);
  no_request_after_abort :
  assert property (@(posedge clk) disable iff (engine_in_reset) $past(
      rst_n && engine_rst_n
  ) && $rose(
      fetch_req_valid
  ) |-> !$past(
      abort
  ));

  // events are held until taken
  event_held :
  assert property (@(posedge clk) disable iff (engine_in_reset)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_code
  ) && $stable(
      ev_addr
  ));
  busy_while_holding :
  assert property (@(posedge clk) disable iff (engine_in_reset) ev_valid |-> !idle);

  // the head moves only on retirement or a ring reset, and rst_n clears it
  // without either
  head_moves :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ring_head != $past(
      ring_head
  ) |-> retire_done || $past(
      ring_reset
  ));
  head_inside_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_head == '0 || ring_head < cfg_ring_size);
  // the head never passes the tail, so an advance leaves the tail off the
  // slot it retired
  head_not_past_tail :
  assert property (@(posedge clk) disable iff (!rst_n) ring_advance |=> ring_tail != $past(
      ring_head
  ));

  // coverage
  event_raised :
  cover property (@(posedge clk) disable iff (engine_in_reset) ev_valid);
  event_waited :
  cover property (@(posedge clk) disable iff (engine_in_reset) ev_valid && !ev_ready);
  fetch_aborted :
  cover property (@(posedge clk) disable iff (engine_in_reset)
      abort && (state_reg == ST_DESC_WAIT || state_reg == ST_MASK_WAIT));
  fetch_stalled :
  cover property (@(posedge clk) disable iff (engine_in_reset) fetch_req_valid && !fetch_req_ready);

endmodule

bind smn_cmdq smn_cmdq_chk u_cmdq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .engine_rst_n    (engine_rst_n),
    .cfg_enable      (cfg_enable),
    .sweep_done      (sweep_done),
    .engine_halted   (engine_halted),
    .engine_resetting(engine_resetting),
    .abort           (abort),
    .cfg_ring_size   (cfg_ring_size),
    .ring_tail       (ring_tail),
    .ring_reset      (ring_reset),
    .ring_head       (ring_head),
    .ring_advance    (ring_advance),
    .fetch_req_valid (fetch_req_valid),
    .fetch_req_ready (fetch_req_ready),
    .fetch_req_addr  (fetch_req_addr),
    .fetch_req_beats (fetch_req_beats),
    .fetch_rsp_valid (fetch_rsp_valid),
    .job_start       (job_start),
    .job_active      (job_active),
    .retire_valid    (retire_valid),
    .retire_done     (retire_done),
    .rec_valid       (rec_valid),
    .rec_ready       (rec_ready),
    .rec_addr        (rec_addr),
    .rec_data        (rec_data),
    .rec_done        (rec_done),
    .idle            (idle),
    .ev_valid        (ev_valid),
    .ev_code         (ev_code),
    .ev_addr         (ev_addr),
    .ev_ready        (ev_ready),
    .state_reg       (state_reg)
);
