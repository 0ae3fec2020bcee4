`include "smn_defs.vh"

module smn_errmgr #(
    parameter NUM_EV = 7
) (
    input wire clk,
    input wire rst_n,

    input  wire [            NUM_EV-1:0] ev_valid,
    input  wire [NUM_EV*`SMN_CODE_W-1:0] ev_code,
    input  wire [NUM_EV*`SMN_UNIT_W-1:0] ev_unit,
    input  wire [NUM_EV*`SMN_AXI_AW-1:0] ev_addr,
    output wire [            NUM_EV-1:0] ev_ready,
    input  wire [    `SMN_EV_DROP_W-1:0] ev_dropped,

    input wire [ 7:0] cfg_retry_limit,
    input wire [31:0] cfg_watchdog,
    input wire        sw_abort,
    input wire        sw_engine_reset,

    input  wire                  job_active,
    input  wire [`SMN_TAG_W-1:0] job_tag,
    input  wire                  job_end,
    output wire                  job_restart,

    input wire cmdq_idle,
    input wire cmdproc_idle,
    input wire dma_idle,
    input wire array_idle,
    input wire accum_idle,
    input wire requant_idle,
    input wire spad_idle,
    input wire sweep_done,

    output wire                    erw_req_valid,
    input  wire                    erw_req_ready,
    output wire [`SMN_SPAD_AW-1:0] erw_req_addr,

    output wire engine_abort,
    output wire write_gate_open,
    output wire engine_rst_n,
    output wire engine_halted,
    output wire engine_resetting,

    output wire                     retire_valid,
    output wire [`SMN_STATUS_W-1:0] retire_status,
    output wire [              7:0] retire_attempts,
    output wire                     retire_record,
    output wire [  `SMN_UNIT_W-1:0] retire_fault_unit,
    output wire [  `SMN_CODE_W-1:0] retire_fault_code,
    output wire [  `SMN_AXI_AW-1:0] retire_fault_addr,
    input  wire                     retire_done,

    output wire                    flog_valid,
    output wire [ `SMN_UNIT_W-1:0] flog_unit,
    output wire [`SMN_CLASS_W-1:0] flog_class,
    output wire [ `SMN_CODE_W-1:0] flog_code,
    output wire [ `SMN_AXI_AW-1:0] flog_addr,
    output wire [  `SMN_TAG_W-1:0] flog_job,
    output wire [             7:0] flog_attempt,
    output wire                    flog_secondary
);

  localparam AW = `SMN_AXI_AW;
  localparam CODE_W = `SMN_CODE_W;
  localparam UNIT_W = `SMN_UNIT_W;
  localparam TAG_W = `SMN_TAG_W;

  // the watchdog is one more event source after the units
  localparam SOURCES = NUM_EV + 1;
  localparam WATCHDOG_SOURCE = NUM_EV;
  localparam ENTRY_W = CODE_W + UNIT_W + AW;
  localparam BODY_W = NUM_EV * ENTRY_W + 1 + 8 + TAG_W;
  localparam LOG_DEPTH = 4;
  localparam LOG_PTR_W = 2;
  localparam SAW = `SMN_SPAD_AW;
  localparam WORD_W = SAW - 3;
  localparam ERW_DEPTH = `SMN_ERW_DEPTH;
  localparam ERW_CNT_W = 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_RETIRE = 3'd3;
  localparam [2:0] ST_DMA_WAIT = 3'd4;
  localparam [2:0] ST_RESET = 3'd5;
  localparam [2:0] ST_SWEEP = 3'd6;

  // drain causes, a larger value overrides a smaller one
  localparam [2:0] CAUSE_NONE = 3'd0;
  localparam [2:0] CAUSE_JOB = 3'd1;
  localparam [2:0] CAUSE_FINAL = 3'd2;
  localparam [2:0] CAUSE_ABORT = 3'd3;
  localparam [2:0] CAUSE_ENGINE = 3'd4;
  localparam [2:0] CAUSE_RESET = 3'd5;

  // sequencing
  reg     [                2:0] state_reg;
  reg     [                2:0] state_next;
  reg     [                2:0] cause_reg;
  reg     [                2:0] cause_next;
  reg     [                7:0] retries_reg;
  reg                           abort_reg;
  reg                           abort_settled_reg;
  reg                           gate_open_reg;
  reg                           job_restart_reg;
  reg                           resetting_reg;
  reg                           halted_reg;
  reg                           engine_rst_n_reg;

  // retirement
  reg                           retire_valid_reg;
  reg     [  `SMN_STATUS_W-1:0] retire_status_reg;
  reg                           retire_record_reg;
  reg                           first_valid_reg;
  reg     [         UNIT_W-1:0] first_unit_reg;
  reg     [         CODE_W-1:0] first_code_reg;
  reg     [             AW-1:0] first_addr_reg;

  // watchdog
  reg     [               31:0] attempt_cycles_reg;
  reg                           watchdog_hit_reg;
  reg                           watchdog_held_reg;

  // error rewrite list
  reg     [         WORD_W-1:0] rewrite_word_reg       [0:ERW_DEPTH-1];
  reg     [      ERW_CNT_W-1:0] rewrite_count_reg;
  reg     [      ERW_CNT_W-1:0] rewrite_index_reg;
  reg                           rewrite_incomplete_reg;
  reg                           rewrite_go_reg;

  // log queue
  reg     [        SOURCES-1:0] cur_valid_reg;
  reg     [         BODY_W-1:0] cur_body_reg;
  reg     [        SOURCES-1:0] queue_valid_reg        [0:LOG_DEPTH-1];
  reg     [         BODY_W-1:0] queue_body_reg         [0:LOG_DEPTH-1];
  reg     [      LOG_PTR_W-1:0] queue_read_reg;
  reg     [      LOG_PTR_W-1:0] queue_write_reg;
  reg     [        LOG_PTR_W:0] queue_count_reg;
  reg                           flog_valid_reg;
  reg     [        ENTRY_W-1:0] flog_entry_reg;
  reg                           flog_secondary_reg;
  reg     [                7:0] flog_attempt_reg;
  reg     [          TAG_W-1:0] flog_job_reg;

  wire    [        SOURCES-1:0] in_valid;
  wire    [SOURCES*ENTRY_W-1:0] in_entry;
  wire    [        SOURCES-1:0] in_loggable;
  wire    [        SOURCES-1:0] in_fault;
  wire    [        SOURCES-1:0] in_job_fault;
  wire    [        SOURCES-1:0] in_final_fault;
  wire    [        SOURCES-1:0] in_engine_fault;
  wire    [         NUM_EV-1:0] in_drain_fault;
  wire                          watchdog_fire;
  wire                          watchdog_pending;
  wire                          room;
  wire                          drop_now;
  wire                          events_held;
  wire                          log_empty;
  wire                          quiet;
  wire                          collecting;
  wire                          rewrite_insert;
  wire    [         WORD_W-1:0] rewrite_word_in;
  reg                           rewrite_match;
  wire                          rewrite_full;
  wire                          rewrite_done;
  wire                          rewrite_clear;
  wire                          new_job;
  wire                          job_running;
  wire                          job_in_progress;
  wire    [                7:0] retries_now;
  wire    [                8:0] attempt_count;
  wire    [                7:0] attempt_number;
  wire                          all_idle;
  wire                          drain_done;
  wire                          retry_allowed;
  wire                          any_engine_fault;
  wire                          reset_request;
  wire                          sweeping;
  wire                          reset_waiting;
  reg     [                2:0] event_cause;
  wire    [                2:0] run_cause;
  wire                          entering_run;
  wire    [         BODY_W-1:0] in_body;
  wire                          in_any;
  wire                          cur_any;
  wire    [        SOURCES-1:0] pick_valid;
  wire    [SOURCES*ENTRY_W-1:0] pick_entries;
  wire    [         BODY_W-1:0] pick_body;
  reg     [        SOURCES-1:0] pick_onehot;
  reg     [        ENTRY_W-1:0] pick_entry;
  wire    [        SOURCES-1:0] remaining;
  wire                          queue_push;
  wire                          queue_pop;
  reg     [        SOURCES-1:0] first_onehot;
  reg     [        ENTRY_W-1:0] first_entry;
  integer                       i;

  // incoming events, with the class taken from code bits [6:4]
  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      wire [CODE_W-1:0] code;
      wire [UNIT_W-1:0] unit;
      wire [    AW-1:0] addr;
      wire [       2:0] event_class;
      wire [CODE_W-1:0] logged_code;
      wire              arrived;
      if (s == WATCHDOG_SOURCE) begin : g_watchdog
        assign in_valid[s] = watchdog_pending && room;
        assign arrived = watchdog_fire;
        assign code = `SMN_EV_WATCHDOG;
        assign unit = `SMN_UNIT_ERRMGR;
        assign addr = {AW{1'b0}};
      end else begin : g_unit
        assign in_valid[s] = ev_valid[s] && room;
        assign arrived = in_valid[s];
        assign code = ev_code[s*CODE_W+:CODE_W];
        assign unit = ev_unit[s*UNIT_W+:UNIT_W];
        assign addr = ev_addr[s*AW+:AW];
        assign in_drain_fault[s] = in_valid[s] && (code[6:4] >= `SMN_CLASS_JOB);
      end
      assign event_class = code[6:4];
      assign in_loggable[s] = in_valid[s] && (event_class != `SMN_CLASS_CORRECTED);
      assign in_fault[s] = arrived && (event_class != `SMN_CLASS_CORRECTED);
      assign in_job_fault[s] = arrived && (event_class == `SMN_CLASS_JOB);
      assign in_final_fault[s] = arrived && (event_class == `SMN_CLASS_JOB_FINAL);
      assign in_engine_fault[s] = arrived && (event_class >= `SMN_CLASS_ENGINE);
      // an engine fault of the reset's own sweep is logged as a reset fault
      assign logged_code = (sweeping && event_class >= `SMN_CLASS_ENGINE) ?
          `SMN_EV_RESET_FAULT : code;
      assign in_entry[s*ENTRY_W+:ENTRY_W] = {logged_code, unit, addr};
    end
  endgenerate

  // From the cycle of the reset request until the engine reset is applied,
  // every event belongs to the aborted work. It is logged as secondary with
  // its own code, never becomes a first fault and never halts the engine.
  assign reset_request = sw_engine_reset && !resetting_reg;
  assign sweeping = (state_reg == ST_RESET) || (state_reg == ST_SWEEP);
  assign reset_waiting = (resetting_reg || reset_request) && !sweeping;

  assign new_job = (state_reg == ST_IDLE) && job_active;
  assign job_running = ((state_reg == ST_RUN) || new_job) && !reset_request;
  assign job_in_progress = (state_reg == ST_RUN) || new_job || (state_reg == ST_DRAIN) ||
      (state_reg == ST_RETIRE);
  assign retries_now = new_job ? 8'd0 : retries_reg;
  assign attempt_count = {1'b0, retries_now} + 9'd1;
  assign attempt_number = attempt_count[8] ? 8'hff : attempt_count[7:0];
  assign any_engine_fault = |in_engine_fault;

  // events are taken while the queue has room for one more cycle of them
  assign room = (queue_count_reg != LOG_DEPTH[LOG_PTR_W:0]);
  assign drop_now = (ev_dropped != {`SMN_EV_DROP_W{1'b0}});
  assign events_held = |ev_valid;

  always @(*) begin
    if (|in_engine_fault) begin
      event_cause = CAUSE_ENGINE;
    end else if (|in_final_fault) begin
      event_cause = CAUSE_FINAL;
    end else if ((|in_job_fault) || drop_now) begin
      event_cause = CAUSE_JOB;
    end else begin
      event_cause = CAUSE_NONE;
    end
  end

  assign run_cause = reset_request ? CAUSE_RESET : (sw_abort && event_cause < CAUSE_ABORT) ?
      CAUSE_ABORT : event_cause;

  // drain end
  assign all_idle = cmdq_idle && cmdproc_idle && dma_idle && array_idle && accum_idle &&
      requant_idle && spad_idle;
  assign quiet = abort_reg && abort_settled_reg && all_idle && !events_held && log_empty;
  assign rewrite_done = (rewrite_count_reg == {ERW_CNT_W{1'b0}}) ||
      (rewrite_go_reg && (rewrite_index_reg == rewrite_count_reg));
  assign drain_done = (state_reg == ST_DRAIN) && quiet && rewrite_done;

  // drain cause
  always @(*) begin
    cause_next = cause_reg;
    case (state_reg)
      ST_IDLE: cause_next = job_active ? run_cause : CAUSE_NONE;
      ST_RUN:  cause_next = run_cause;
      ST_DRAIN: begin
        if (reset_request) begin
          cause_next = CAUSE_RESET;
        end else if (any_engine_fault && cause_reg < CAUSE_ENGINE) begin
          cause_next = CAUSE_ENGINE;
        end else if (sw_abort && cause_reg < CAUSE_ABORT) begin
          cause_next = CAUSE_ABORT;
        end
      end
      default: ;
    endcase
  end

  assign retry_allowed = (cause_next == CAUSE_JOB) && (retries_now < cfg_retry_limit) &&
      !rewrite_incomplete_reg && !drop_now;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (job_active) begin
          state_next = (run_cause != CAUSE_NONE) ? ST_DRAIN : ST_RUN;
        end else if (reset_request || resetting_reg) begin
          state_next = ST_DMA_WAIT;
        end
      end
      ST_RUN: begin
        if (run_cause != CAUSE_NONE) begin
          state_next = ST_DRAIN;
        end else if (job_end) begin
          state_next = ST_RETIRE;
        end
      end
      ST_DRAIN: begin
        if (drain_done) begin
          state_next = retry_allowed ? ST_RUN : ST_RETIRE;
        end
      end
      ST_RETIRE: begin
        if (retire_done) begin
          state_next = (resetting_reg || reset_request) ? ST_DMA_WAIT : ST_IDLE;
        end
      end
      ST_DMA_WAIT: begin
        if (dma_idle && spad_idle && !events_held) begin
          state_next = ST_RESET;
        end
      end
      ST_RESET: begin
        state_next = ST_SWEEP;
      end
      ST_SWEEP: begin
        if (sweep_done) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  assign entering_run = (state_next == ST_RUN) && (state_reg != ST_RUN);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      cause_reg         <= CAUSE_NONE;
      retries_reg       <= 8'd0;
      abort_reg         <= 1'b0;
      abort_settled_reg <= 1'b0;
      gate_open_reg     <= 1'b1;
      job_restart_reg   <= 1'b0;
      retire_valid_reg  <= 1'b0;
      retire_status_reg <= `SMN_STATUS_NONE;
      retire_record_reg <= 1'b0;
    end else begin
      state_reg         <= state_next;
      cause_reg         <= cause_next;
      abort_reg         <= (state_next == ST_DRAIN);
      abort_settled_reg <= abort_reg && (state_next == ST_DRAIN);
      job_restart_reg   <= 1'b0;
      retire_valid_reg  <= 1'b0;
      if (state_next == ST_DRAIN) begin
        gate_open_reg <= 1'b0;
      end else if (state_next != ST_DRAIN && state_reg == ST_DRAIN) begin
        gate_open_reg <= 1'b1;
      end
      if (!job_in_progress || new_job) begin
        retries_reg <= 8'd0;
      end else if (drain_done && retry_allowed) begin
        retries_reg     <= retries_reg + 8'd1;
        job_restart_reg <= 1'b1;
      end
      if (state_next == ST_RETIRE && state_reg != ST_RETIRE) begin
        retire_valid_reg <= 1'b1;
        case (cause_next)
          CAUSE_NONE: retire_status_reg <= `SMN_STATUS_OK;
          CAUSE_JOB: retire_status_reg <= `SMN_STATUS_FAILED;
          CAUSE_FINAL: retire_status_reg <= `SMN_STATUS_REJECTED;
          CAUSE_ABORT: retire_status_reg <= `SMN_STATUS_ABORTED;
          CAUSE_ENGINE: retire_status_reg <= `SMN_STATUS_ENGINE_FAULT;
          default: retire_status_reg <= `SMN_STATUS_ENGINE_RESET;
        endcase
        retire_record_reg <= (cause_next != CAUSE_ENGINE) && (cause_next != CAUSE_RESET);
      end
    end
  end

  // first fault of the job
  always @(*) begin
    first_onehot = in_fault & ~(in_fault -{{(SOURCES - 1) {1'b0}}, 1'b1});
    first_entry  = {ENTRY_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (first_onehot[i]) begin
        first_entry = in_entry[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      first_unit_reg  <= {UNIT_W{1'b0}};
      first_code_reg  <= {CODE_W{1'b0}};
      first_addr_reg  <= {AW{1'b0}};
    end else if (job_running && !(first_valid_reg && !new_job) && |in_fault) begin
      first_valid_reg <= 1'b1;
      {first_code_reg, first_unit_reg, first_addr_reg} <= first_entry;
    end else if (!job_in_progress || new_job) begin
      first_valid_reg <= 1'b0;
      first_unit_reg  <= {UNIT_W{1'b0}};
      first_code_reg  <= {CODE_W{1'b0}};
      first_addr_reg  <= {AW{1'b0}};
    end
  end

  // engine reset and halt
  always @(posedge clk) begin
    if (!rst_n) begin
      resetting_reg    <= 1'b0;
      halted_reg       <= 1'b0;
      engine_rst_n_reg <= 1'b0;
    end else begin
      engine_rst_n_reg <= (state_next != ST_RESET);
      if (reset_request) begin
        resetting_reg <= 1'b1;
      end else if (state_reg == ST_SWEEP && sweep_done) begin
        resetting_reg <= 1'b0;
      end
      if (state_reg == ST_RESET) begin
        halted_reg <= any_engine_fault;
      end else if (any_engine_fault && !reset_waiting) begin
        halted_reg <= 1'b1;
      end
    end
  end

  // watchdog of the current attempt. It starts the drain as it fires, but its
  // log entry waits for room like a unit's event. The watchdog fires only
  // while an attempt runs, so its entry is never secondary, even when it
  // enters the queue during the drain. A reset request in the same cycle
  // ends the attempt first.
  assign watchdog_fire = (state_reg == ST_RUN) && watchdog_hit_reg && !reset_request;
  assign watchdog_pending = watchdog_fire || watchdog_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      attempt_cycles_reg <= 32'd0;
      watchdog_hit_reg   <= 1'b0;
      watchdog_held_reg  <= 1'b0;
    end else begin
      watchdog_held_reg <= watchdog_pending && !room;
      if (entering_run) begin
        attempt_cycles_reg <= 32'd0;
      end else if (state_reg == ST_RUN) begin
        attempt_cycles_reg <= attempt_cycles_reg + 32'd1;
      end
      watchdog_hit_reg <= !entering_run && (state_reg == ST_RUN) && (state_next == ST_RUN) &&
          (cfg_watchdog != 32'd0) && (attempt_cycles_reg >= cfg_watchdog);
    end
  end

  // log queue: one bundle per cycle with events, emitted lowest source first
  // The watchdog's entry is a constant, so the queue holds the units' entries
  // alone and the watchdog's entry is added back when a bundle is read.
  assign in_body = {
    in_entry[NUM_EV*ENTRY_W-1:0],
    !job_running,
    job_in_progress ? attempt_number : 8'd0,
    job_in_progress ? job_tag : {TAG_W{1'b0}}
  };
  assign in_any = |in_loggable;
  assign cur_any = |cur_valid_reg;
  assign log_empty = !cur_any && (queue_count_reg == {(LOG_PTR_W + 1) {1'b0}}) &&
      !flog_valid_reg && !watchdog_held_reg;
  assign pick_valid = cur_any ? cur_valid_reg : in_loggable;
  assign pick_body = cur_any ? cur_body_reg : in_body;
  assign pick_entries = {
    in_entry[WATCHDOG_SOURCE*ENTRY_W+:ENTRY_W], pick_body[BODY_W-1-:NUM_EV*ENTRY_W]
  };
  assign remaining = pick_valid & ~pick_onehot;
  assign queue_pop = cur_any && (remaining == {SOURCES{1'b0}}) &&
      (queue_count_reg != {(LOG_PTR_W + 1) {1'b0}});
  assign queue_push = cur_any && in_any &&
      !((remaining == {SOURCES{1'b0}}) && (queue_count_reg == {(LOG_PTR_W + 1) {1'b0}}));

  always @(*) begin
    pick_onehot = pick_valid & ~(pick_valid -{{(SOURCES - 1) {1'b0}}, 1'b1});
    pick_entry  = {ENTRY_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (pick_onehot[i]) begin
        pick_entry = pick_entries[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg   <= {SOURCES{1'b0}};
      queue_read_reg  <= {LOG_PTR_W{1'b0}};
      queue_write_reg <= {LOG_PTR_W{1'b0}};
      queue_count_reg <= {(LOG_PTR_W + 1) {1'b0}};
    end else begin
      if (!cur_any) begin
        cur_valid_reg <= remaining;
      end else if (remaining != {SOURCES{1'b0}}) begin
        cur_valid_reg <= remaining;
      end else if (queue_pop) begin
        cur_valid_reg <= queue_valid_reg[queue_read_reg];
      end else begin
        cur_valid_reg <= in_loggable;
      end
      if (queue_pop) begin
        queue_read_reg <= queue_read_reg + {{(LOG_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (queue_push) begin
        queue_write_reg <= queue_write_reg + {{(LOG_PTR_W - 1) {1'b0}}, 1'b1};
      end
      queue_count_reg <= queue_count_reg + {{LOG_PTR_W{1'b0}}, queue_push} -
          {{LOG_PTR_W{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (!cur_any) begin
      cur_body_reg <= in_body;
    end else if (remaining == {SOURCES{1'b0}}) begin
      cur_body_reg <= queue_pop ? queue_body_reg[queue_read_reg] : in_body;
    end
    if (queue_push) begin
      queue_valid_reg[queue_write_reg] <= in_loggable;
      queue_body_reg[queue_write_reg]  <= in_body;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flog_valid_reg     <= 1'b0;
      flog_entry_reg     <= {ENTRY_W{1'b0}};
      flog_secondary_reg <= 1'b0;
      flog_attempt_reg   <= 8'd0;
      flog_job_reg       <= {TAG_W{1'b0}};
    end else begin
      flog_valid_reg <= |pick_valid;
      if (|pick_valid) begin
        flog_entry_reg     <= pick_entry;
        flog_secondary_reg <= pick_body[8+TAG_W] && !pick_onehot[WATCHDOG_SOURCE];
        flog_attempt_reg   <= pick_body[TAG_W+:8];
        flog_job_reg       <= pick_body[TAG_W-1:0];
      end
    end
  end

  // error rewrite list, filled from the log output
  assign collecting = (state_reg == ST_RUN) || (state_reg == ST_DRAIN);
  assign rewrite_word_in = flog_entry_reg[3+:WORD_W];
  assign rewrite_insert = collecting && flog_valid_reg &&
      (flog_entry_reg[ENTRY_W-1-:CODE_W] == `SMN_EV_ECC_DOUBLE);
  assign rewrite_full = (rewrite_count_reg == ERW_DEPTH[ERW_CNT_W-1:0]);
  assign rewrite_clear = new_job || drain_done;

  always @(*) begin
    rewrite_match = 1'b0;
    for (i = 0; i < ERW_DEPTH; i = i + 1) begin
      if ((i < rewrite_count_reg) && (rewrite_word_reg[i] == rewrite_word_in)) begin
        rewrite_match = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rewrite_count_reg      <= {ERW_CNT_W{1'b0}};
      rewrite_index_reg      <= {ERW_CNT_W{1'b0}};
      rewrite_incomplete_reg <= 1'b0;
      rewrite_go_reg         <= 1'b0;
    end else if (rewrite_clear) begin
      rewrite_count_reg      <= {ERW_CNT_W{1'b0}};
      rewrite_index_reg      <= {ERW_CNT_W{1'b0}};
      rewrite_incomplete_reg <= 1'b0;
      rewrite_go_reg         <= 1'b0;
    end else begin
      if (rewrite_insert && !rewrite_match) begin
        if (rewrite_full) begin
          rewrite_incomplete_reg <= 1'b1;
        end else begin
          rewrite_count_reg <= rewrite_count_reg + {{(ERW_CNT_W - 1) {1'b0}}, 1'b1};
        end
      end
      if (drop_now && (collecting || new_job)) begin
        rewrite_incomplete_reg <= 1'b1;
      end
      rewrite_go_reg <= (state_reg == ST_DRAIN) && (rewrite_go_reg || quiet);
      if (erw_req_valid && erw_req_ready) begin
        rewrite_index_reg <= rewrite_index_reg + {{(ERW_CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (rewrite_insert && !rewrite_match && !rewrite_full) begin
      rewrite_word_reg[rewrite_count_reg[ERW_CNT_W-2:0]] <= rewrite_word_in;
    end
  end

  assign erw_req_valid = rewrite_go_reg && (rewrite_index_reg != rewrite_count_reg);
  assign erw_req_addr = {rewrite_word_reg[rewrite_index_reg[ERW_CNT_W-2:0]], 3'b000};

  assign ev_ready = {NUM_EV{room}};
  assign job_restart = job_restart_reg;
  assign engine_abort = abort_reg;
  assign write_gate_open = gate_open_reg;
  // rst_n is folded in so that the engine is in reset from the first cycle
  // of rst_n, before the register has been reset itself
  assign engine_rst_n = engine_rst_n_reg && rst_n;
  assign engine_halted = halted_reg;
  // the request itself counts, so that the command queue starts no fetch in
  // its cycle and no job becomes active while the reset waits
  assign engine_resetting = resetting_reg || sw_engine_reset;

  assign retire_valid = retire_valid_reg;
  assign retire_status = retire_status_reg;
  assign retire_attempts = attempt_number;
  assign retire_record = retire_record_reg;
  assign retire_fault_unit = first_unit_reg;
  assign retire_fault_code = first_code_reg;
  assign retire_fault_addr = first_addr_reg;

  assign flog_valid = flog_valid_reg;
  assign flog_code = flog_entry_reg[ENTRY_W-1-:CODE_W];
  assign flog_unit = flog_entry_reg[AW+:UNIT_W];
  assign flog_addr = flog_entry_reg[AW-1:0];
  assign flog_class = flog_code[6:4];
  assign flog_job = flog_job_reg;
  assign flog_attempt = flog_attempt_reg;
  assign flog_secondary = flog_secondary_reg;

endmodule
