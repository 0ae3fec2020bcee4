`include "smn_defs.vh"

module smn_npu_top_chk #(
    parameter NUM_EV = 7
) (
    input wire clk,
    input wire rst_n,
    input wire engine_rst_n,

    input wire                     job_active,
    input wire                     job_start,
    input wire                     job_restart,
    input wire                     engine_abort,
    input wire                     engine_resetting,
    input wire                     sw_abort,
    input wire                     sw_engine_reset,
    input wire                     retire_valid,
    input wire                     retire_record,
    input wire                     retire_done,
    input wire [`SMN_STATUS_W-1:0] retire_done_status,

    input wire [            NUM_EV-1:0] ev_valid,
    input wire [            NUM_EV-1:0] ev_ready,
    input wire [NUM_EV*`SMN_CODE_W-1:0] ev_code,
    input wire [NUM_EV*`SMN_UNIT_W-1:0] ev_unit,
    input wire                          watchdog_taken,
    input wire [    `SMN_EV_DROP_W-1:0] ev_dropped,
    input wire                          flog_valid,
    input wire [      `SMN_CLASS_W-1:0] flog_class,
    input wire                          erw_req_valid,
    input wire [      `SMN_SPAD_AW-1:0] erw_req_addr,

    input wire                    m_axi_awvalid,
    input wire                    m_axi_awready,
    input wire [`SMN_AXI_IDW-1:0] m_axi_awid,

    input wire [`SMN_STATUS_W-1:0] retire_status,
    input wire                     accum_idle,
    input wire                     dma_event_hold,
    input wire [             27:0] spad_evq_count,
    input wire [             13:0] spad_inflight,

    input wire                    smx_req_valid,
    input wire                    smx_req_ready,
    input wire                    smx_req_write,
    input wire [`SMN_SPAD_AW-1:0] smx_req_addr,
    input wire                    lnm_req_valid,
    input wire                    lnm_req_ready,
    input wire                    lnm_req_write,
    input wire [`SMN_SPAD_AW-1:0] lnm_req_addr,
    input wire                    rqw_req_valid,
    input wire                    rqw_req_ready,
    input wire [`SMN_SPAD_AW-1:0] rqw_req_addr
);

  localparam CODE_W = `SMN_CODE_W;
  localparam COUNT_W = 8;
  localparam [`SMN_SPAD_AW-1:0] PARAM_END = 21'h104000;
  localparam TRACE_ABORT = 0;
  localparam TRACE_SMX_READ = 1;
  localparam TRACE_LNM_READ = 2;
  localparam TRACE_EVENT_WAITS = 3;
  localparam TRACE_RQW_WRITE = 4;

  reg                   job_open_reg;
  reg                   retire_seen_reg;
  reg     [        1:0] records_reg;
  reg                   posted_reg;
  reg                   gated_reg;
  reg                   aw_waiting_reg;
  reg     [COUNT_W-1:0] unlogged_reg;
  reg                   abort_reg;

  wire    [ NUM_EV-1:0] taken;
  wire    [ NUM_EV-1:0] taken_job_fatal;
  wire    [ NUM_EV-1:0] taken_loggable;
  wire                  fault_taken;
  wire                  attempt_live;
  wire                  attempt_ends;
  wire                  aw_start;
  wire                  aw_data;
  wire                  record_aw;
  reg     [COUNT_W-1:0] loggable_now;
  integer               i;

  // The past values below are taken of expressions on the ports, never of
  // local wires, because Verilator took a stale past value of a local wire.
  function automatic job_fatal_taken(input [NUM_EV-1:0] valid, input [NUM_EV-1:0] ready,
                                     input [NUM_EV*CODE_W-1:0] codes);
    integer k;
    begin
      job_fatal_taken = 1'b0;
      for (k = 0; k < NUM_EV; k = k + 1) begin
        if (valid[k] && ready[k] && codes[k*CODE_W+4+:`SMN_CLASS_W] >= `SMN_CLASS_JOB) begin
          job_fatal_taken = 1'b1;
        end
      end
    end
  endfunction

  function automatic job_event_held(input [NUM_EV-1:0] valid,
                                    input [NUM_EV*`SMN_UNIT_W-1:0] unit_codes);
    integer k;
    begin
      job_event_held = 1'b0;
      for (k = 0; k < NUM_EV; k = k + 1) begin
        if (valid[k] && unit_codes[k*`SMN_UNIT_W+:`SMN_UNIT_W] != `SMN_UNIT_SCRUBBER) begin
          job_event_held = 1'b1;
        end
      end
    end
  endfunction

  // events as the error manager takes them
  genvar s;
  generate
    for (s = 0; s < NUM_EV; s = s + 1) begin : g_source
      wire [CODE_W-1:0] code = ev_code[s*CODE_W+:CODE_W];
      wire [`SMN_CLASS_W-1:0] event_class = code[4+:`SMN_CLASS_W];
      assign taken[s] = ev_valid[s] && ev_ready[s];
      assign taken_job_fatal[s] = taken[s] && (event_class >= `SMN_CLASS_JOB);
      assign taken_loggable[s] = taken[s] && (event_class != `SMN_CLASS_CORRECTED);

      // the code is sampled from the port slice, not from the local wire,
      // because Verilator took a stale past value of the wire here
      held_until_taken :
      assert property (@(posedge clk) disable iff (!rst_n || !engine_rst_n)
          ev_valid[s] && !ev_ready[s] |=> ev_valid[s] && $stable(
          ev_code[s*CODE_W+:CODE_W]
      ));

      known_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          taken[s] |-> code != `SMN_EV_NONE && !code[7]);
    end
  endgenerate

  assign fault_taken = (|taken_job_fatal) || watchdog_taken ||
      (ev_dropped != {`SMN_EV_DROP_W{1'b0}});

  always @(*) begin
    loggable_now = {{(COUNT_W - 1) {1'b0}}, watchdog_taken};
    for (i = 0; i < NUM_EV; i = i + 1) begin
      loggable_now = loggable_now + {{(COUNT_W - 1) {1'b0}}, taken_loggable[i]};
    end
  end

  // job lifetime, from the descriptor fetch to the head advance
  always @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg    <= 1'b0;
      retire_seen_reg <= 1'b0;
      records_reg     <= 2'd0;
    end else begin
      if ($rose(job_active)) begin
        job_open_reg    <= 1'b1;
        retire_seen_reg <= 1'b0;
        records_reg     <= 2'd0;
      end
      if (retire_valid) begin
        retire_seen_reg <= 1'b1;
      end
      if (record_aw && records_reg != 2'd3) begin
        records_reg <= records_reg + 2'd1;
      end
      if (retire_done) begin
        job_open_reg <= 1'b0;
      end
    end
  end

  assign attempt_live = job_active && !retire_seen_reg;
  assign attempt_ends = job_restart || retire_valid || !job_active;
  assign aw_data = m_axi_awid != `SMN_ID_RECORD;
  assign record_aw = m_axi_awvalid && m_axi_awready && !aw_data;

  // every accepted job retires exactly once with a status
  accept_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      job_active
  ) |-> !job_open_reg);
  retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> job_open_reg && !retire_seen_reg);
  done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_done |-> job_open_reg && retire_seen_reg);
  done_has_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_done |-> retire_done_status >= `SMN_STATUS_OK &&
                      retire_done_status <= `SMN_STATUS_ENGINE_RESET);
  // a job ended by rst_n itself is abandoned, not retired
  active_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      job_active
  ) |-> retire_done);
  // an engine reset withdraws a record that the DMA has not taken
  record_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_done |-> records_reg == {1'b0, retire_record} ||
      (retire_record && records_reg == 2'd0 &&
       retire_done_status == `SMN_STATUS_ENGINE_RESET && $past(
      engine_resetting
  )));
  record_inside_retirement :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_aw |-> job_open_reg && retire_seen_reg);
  no_engine_reset_under_job :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_rst_n |-> !job_open_reg);
  no_start_under_abort :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !engine_abort);

  // no data write address of a faulted attempt after its fault is posted; an
  // address already presented when the gate closes keeps awvalid until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      posted_reg     <= 1'b0;
      gated_reg      <= 1'b0;
      aw_waiting_reg <= 1'b0;
    end else begin
      aw_waiting_reg <= m_axi_awvalid && !m_axi_awready;
      posted_reg <= (posted_reg && !attempt_ends) || (fault_taken && attempt_live && !retire_valid);
      gated_reg <= posted_reg && !attempt_ends;
    end
  end

  assign aw_start = m_axi_awvalid && !aw_waiting_reg;

  no_write_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) gated_reg |-> !(aw_start && aw_data));

  // a corrected error is neither logged nor a cause of an abort, and every
  // taken fault of class 1 or higher is logged exactly once
  always @(posedge clk) begin
    if (!rst_n) begin
      unlogged_reg <= {COUNT_W{1'b0}};
    end else begin
      unlogged_reg <= unlogged_reg + loggable_now - {{(COUNT_W - 1) {1'b0}}, flog_valid};
    end
  end

  logged_class :
  assert property (@(posedge clk) disable iff (!rst_n) flog_valid |-> flog_class != '0);
  logged_was_taken :
  assert property (@(posedge clk) disable iff (!rst_n) flog_valid |-> unlogged_reg != '0);
  logged_soon :
  assert property (@(posedge clk) disable iff (!rst_n) unlogged_reg <= 8'd40);
  abort_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      engine_abort
  ) |-> $past(
      job_fatal_taken(
          ev_valid, ev_ready, ev_code
      ) || watchdog_taken || ev_dropped != '0 || sw_abort || sw_engine_reset || engine_resetting
  ));
  rewrite_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) erw_req_valid |-> engine_abort);
  rewrite_whole_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      erw_req_valid |-> erw_req_addr[2:0] == 3'd0 && erw_req_addr < PARAM_END);

  // A job that retires OK on END must leave no event in any unit, because
  // the event would be taken during the next job. The scrubber's events
  // belong to no job.
  end_leaves_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid && retire_status == `SMN_STATUS_OK |-> $past(
      rst_n
  ) && ($past(
      !job_event_held(
          ev_valid, ev_unit
      ) && accum_idle && !dma_event_hold && spad_evq_count == 28'd0 && spad_inflight == 14'd0
  )));

  // trace for the testbench
  import "DPI-C" function void smn_top_trace(
    input int kind,
    input int address
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg <= 1'b0;
    end else begin
      abort_reg <= engine_abort;
      if (engine_abort && !abort_reg) begin
        smn_top_trace(TRACE_ABORT, 0);
      end
      if (smx_req_valid && smx_req_ready && !smx_req_write) begin
        smn_top_trace(TRACE_SMX_READ, int'(smx_req_addr));
      end
      if (lnm_req_valid && lnm_req_ready && !lnm_req_write) begin
        smn_top_trace(TRACE_LNM_READ, int'(lnm_req_addr));
      end
      if (rqw_req_valid && rqw_req_ready) begin
        smn_top_trace(TRACE_RQW_WRITE, int'(rqw_req_addr));
      end
      if ((ev_valid & ~ev_ready) != {NUM_EV{1'b0}}) begin
        smn_top_trace(TRACE_EVENT_WAITS, 0);
      end
    end
  end

  // coverage
  fault_in_attempt :
  cover property (@(posedge clk) disable iff (!rst_n) fault_taken && attempt_live);
  address_at_gate :
  cover property (@(posedge clk) disable iff (!rst_n) posted_reg && aw_start && aw_data);

endmodule

bind smn_npu_top smn_npu_top_chk #(
    .NUM_EV(NUM_EV)
) u_npu_top_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .engine_rst_n      (engine_rst_n),
    .job_active        (job_active),
    .job_start         (job_start),
    .job_restart       (job_restart),
    .engine_abort      (engine_abort),
    .engine_resetting  (engine_resetting),
    .sw_abort          (sw_abort),
    .sw_engine_reset   (sw_engine_reset),
    .retire_valid      (retire_valid),
    .retire_record     (retire_record),
    .retire_done       (retire_done),
    .retire_done_status(retire_done_status),
    .ev_valid          (ev_valid),
    .ev_ready          (ev_ready),
    .ev_code           (ev_code),
    .ev_unit           (ev_unit),
    .watchdog_taken    (u_errmgr.in_valid[NUM_EV]),
    .ev_dropped        (ev_dropped),
    .flog_valid        (flog_valid),
    .flog_class        (flog_class),
    .erw_req_valid     (erw_req_valid),
    .erw_req_addr      (erw_req_addr),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .retire_status     (retire_status),
    .accum_idle        (accum_idle),
    .dma_event_hold    (u_dma.event_hold),
    // the read ports' queues and pipelines, without the scrubber's queue
    .spad_evq_count    (u_spad.evq_count[27:0]),
    .spad_inflight     ({13'd0, (u_spad.port_inflight != 27'd0) || (u_spad.buffer_count != 18'd0)}),
    .smx_req_valid     (u_spad.smx_req_valid),
    .smx_req_ready     (u_spad.smx_req_ready),
    .smx_req_write     (u_spad.smx_req_write),
    .smx_req_addr      (u_spad.smx_req_addr),
    .lnm_req_valid     (u_spad.lnm_req_valid),
    .lnm_req_ready     (u_spad.lnm_req_ready),
    .lnm_req_write     (u_spad.lnm_req_write),
    .lnm_req_addr      (u_spad.lnm_req_addr),
    .rqw_req_valid     (u_spad.rqw_req_valid),
    .rqw_req_ready     (u_spad.rqw_req_ready),
    .rqw_req_addr      (u_spad.rqw_req_addr)
);
