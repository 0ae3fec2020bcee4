`include "smn_defs.vh"

module smn_errmgr_chk #(
    parameter NUM_EV   = 7,
    parameter ENTRY_W  = `SMN_CODE_W + `SMN_UNIT_W + `SMN_AXI_AW,
    parameter BUNDLE_W = (NUM_EV + 1) * ENTRY_W
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [       NUM_EV-1:0] in_drain_fault,
    input wire                     watchdog_fire,
    input wire                     watchdog_taken,
    input wire [         NUM_EV:0] in_loggable,
    input wire [     BUNDLE_W-1:0] in_entry,
    input wire [      ENTRY_W-1:0] flog_entry,
    input wire                     job_running,
    input wire                     job_active,
    input wire                     job_restart,
    input wire                     all_idle,
    input wire                     engine_abort,
    input wire                     write_gate_open,
    input wire                     engine_rst_n,
    input wire                     engine_halted,
    input wire                     reset_waiting,
    input wire                     dma_idle,
    input wire                     spad_idle,
    input wire                     retire_valid,
    input wire [`SMN_STATUS_W-1:0] retire_status,
    input wire                     retire_record,
    input wire                     retire_done,
    input wire                     queue_push,
    input wire                     queue_pop,
    input wire [              2:0] queue_count_reg,
    input wire                     in_any,
    input wire                     cur_any,
    input wire                     flog_valid,
    input wire [       NUM_EV-1:0] ev_valid,
    input wire                     room,
    input wire                     watchdog_held_reg,
    input wire                     state_drain,
    input wire                     quiet,
    input wire                     drain_done,
    input wire                     retry_allowed,
    input wire                     rewrite_incomplete_reg,
    input wire [              3:0] rewrite_count_reg,
    input wire [              3:0] rewrite_index_reg,
    input wire                     erw_req_valid,
    input wire                     erw_req_ready,
    input wire [ `SMN_SPAD_AW-1:0] erw_req_addr
);

  localparam LOG_DEPTH = 4;

  reg job_open_reg;
  reg retired_reg;

  // one retirement per accepted job
  always @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg <= 1'b0;
      retired_reg  <= 1'b0;
    end else begin
      if ($rose(job_active)) begin
        job_open_reg <= 1'b1;
        retired_reg  <= 1'b0;
      end
      if (retire_valid) begin
        retired_reg <= 1'b1;
      end
      if (retire_done) begin
        job_open_reg <= 1'b0;
      end
    end
  end

  retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> job_active && job_open_reg && !retired_reg);
  // a job ended by rst_n itself is abandoned, not retired
  job_retires :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      job_active
  ) |-> retired_reg || retire_valid);
  done_follows_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_done |-> retired_reg);

  // restarts and fault retirements come after a completed drain
  restart_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) job_restart |-> $past(
      rst_n
  ) && ($past(
      engine_abort && all_idle
  )));
  fault_retire_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid && retire_status != `SMN_STATUS_OK |-> $past(
      rst_n
  ) && ($past(
      engine_abort && all_idle
  )));
  engine_statuses_without_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_record == (retire_status != `SMN_STATUS_ENGINE_FAULT &&
                                         retire_status != `SMN_STATUS_ENGINE_RESET));

  // write gate of a faulted attempt
  gate_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_running && (|in_drain_fault || watchdog_fire) |=> !write_gate_open);
  gate_stays_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_gate_open ##1 write_gate_open |-> job_restart || retire_valid);
  gate_closed_until_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_running && (|in_drain_fault || watchdog_taken) |=>
      !write_gate_open until (job_restart || retire_valid));
  gate_reopens :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_restart || retire_valid |-> write_gate_open);

  // engine reset
  engine_reset_follows_reset :
  assert property (@(posedge clk) !rst_n |=> !engine_rst_n);
  engine_reset_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_rst_n |=> engine_rst_n);
  engine_reset_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      engine_rst_n
  ) |-> $past(
      dma_idle && spad_idle && ev_valid == '0
  ));
  waiting_never_halts :
  assert property (@(posedge clk) disable iff (!rst_n) reset_waiting |=> engine_halted == $past(
      engine_halted
  ));
  waiting_runs_no_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) reset_waiting |-> !job_running);

  // fault log queue
  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_count_reg < LOG_DEPTH || queue_pop);
  logged_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) in_any && !cur_any |=> flog_valid);

  // every event taken is logged once, in order
  localparam LOG_CAPACITY = (LOG_DEPTH + 2) * (NUM_EV + 1);

  logic [ENTRY_W-1:0] log_model_reg[LOG_CAPACITY];
  int log_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_count_reg <= 0;
    end else begin
      logic [ENTRY_W-1:0] list[LOG_CAPACITY+NUM_EV+1];
      int length;
      length = 0;
      for (int index = 0; index < log_count_reg; index++) begin
        if (!(flog_valid && index == 0)) begin
          list[length] = log_model_reg[index];
          length++;
        end
      end
      for (int source = 0; source <= NUM_EV; source++) begin
        if (in_loggable[source]) begin
          list[length] = in_entry[source*ENTRY_W+:ENTRY_W];
          length++;
        end
      end
      for (int index = 0; index < LOG_CAPACITY; index++) begin
        if (index < length) log_model_reg[index] <= list[index];
      end
      log_count_reg <= length;
    end
  end

  logged_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      flog_valid |-> log_count_reg != 0 && flog_entry == log_model_reg[0]);
  logged_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n) log_count_reg != 0 |-> flog_valid);

  // events wait in their units while the queue is full, never long
  queue_frees :
  assert property (@(posedge clk) disable iff (!rst_n) !room |-> ##[1:40] room);
  drain_waits_for_events :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> ev_valid == '0 &&
                   !watchdog_held_reg && !cur_any && !flog_valid);

  // error rewrite
  rewrite_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) erw_req_valid |-> state_drain &&
                   engine_abort);
  rewrite_held :
  assert property (@(posedge clk) disable iff (!rst_n) erw_req_valid && !erw_req_ready |=>
                   erw_req_valid && $stable(
      erw_req_addr
  ));
  rewrite_addr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) erw_req_valid |-> erw_req_addr[2:0] == 3'd0);
  rewrite_within_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewrite_count_reg <= `SMN_ERW_DEPTH && rewrite_index_reg <= rewrite_count_reg);
  drain_ends_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> quiet && !erw_req_valid);
  incomplete_never_retries :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_done && rewrite_incomplete_reg |-> !retry_allowed);

  // coverage
  rewrote :
  cover property (@(posedge clk) disable iff (!rst_n) erw_req_valid && erw_req_ready);
  rewrite_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) drain_done && rewrite_incomplete_reg);
  queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !room && |ev_valid);
  log_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) queue_push);
  restarted :
  cover property (@(posedge clk) disable iff (!rst_n) job_restart);

endmodule

bind smn_errmgr smn_errmgr_chk #(
    .NUM_EV(NUM_EV)
) u_errmgr_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .in_drain_fault        (in_drain_fault),
    .watchdog_fire         (watchdog_fire),
    .watchdog_taken        (in_valid[NUM_EV]),
    .in_loggable           (in_loggable),
    .in_entry              (in_entry),
    .flog_entry            (flog_entry_reg),
    .job_running           (job_running),
    .job_active            (job_active),
    .job_restart           (job_restart),
    .all_idle              (all_idle),
    .engine_abort          (engine_abort),
    .write_gate_open       (write_gate_open),
    .engine_rst_n          (engine_rst_n),
    .engine_halted         (engine_halted),
    .reset_waiting         (reset_waiting),
    .dma_idle              (dma_idle),
    .spad_idle             (spad_idle),
    .retire_valid          (retire_valid),
    .retire_status         (retire_status),
    .retire_record         (retire_record),
    .retire_done           (retire_done),
    .queue_push            (queue_push),
    .queue_pop             (queue_pop),
    .queue_count_reg       (queue_count_reg),
    .in_any                (in_any),
    .cur_any               (cur_any),
    .flog_valid            (flog_valid_reg),
    .ev_valid              (ev_valid),
    .room                  (room),
    .watchdog_held_reg     (watchdog_held_reg),
    .state_drain           (state_reg == 3'd2),
    .quiet                 (quiet),
    .drain_done            (drain_done),
    .retry_allowed         (retry_allowed),
    .rewrite_incomplete_reg(rewrite_incomplete_reg),
    .rewrite_count_reg     (rewrite_count_reg),
    .rewrite_index_reg     (rewrite_index_reg),
    .erw_req_valid         (erw_req_valid),
    .erw_req_ready         (erw_req_ready),
    .erw_req_addr          (erw_req_addr)
);
