`include "smn_defs.vh"

module smn_errmgr_formal #(
    parameter CHECK_LOG = 1,
    parameter CHECK_GATE = 1,
    parameter CHECK_WATCHDOG = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               1:0] ev_valid,
    input logic [               5:0] ev_class,
    input logic [               1:0] ev_detail,
    input logic [               1:0] ev_word,
    input logic [`SMN_EV_DROP_W-1:0] ev_dropped,
    input logic [               7:0] cfg_retry_limit,
    input logic [               2:0] cfg_watchdog_low,
    input logic                      sw_abort,
    input logic                      sw_engine_reset,
    input logic                      job_active,
    input logic                      job_end,
    input logic [               6:0] unit_idle,
    input logic                      sweep_done,
    input logic                      erw_req_ready,
    input logic                      retire_done,
    input logic                      watch,
    input logic [               1:0] watch_source
);

  localparam NUM_EV = 2;
  localparam SOURCES = NUM_EV + 1;
  localparam AW = `SMN_AXI_AW;
  localparam CODE_W = `SMN_CODE_W;
  localparam UNIT_W = `SMN_UNIT_W;
  localparam ENTRY_W = CODE_W + UNIT_W + AW;
  localparam COUNT_W = 6;

  // each source has its own unit, and an event carries only its class, one
  // more code bit and one address bit; the log moves entries without looking
  // into them, and the constant bits keep the queue small in the proof
  wire [NUM_EV*CODE_W-1:0] ev_code = {
    1'b0, ev_class[5:3], 3'b000, ev_detail[1], 1'b0, ev_class[2:0], 3'b000, ev_detail[0]
  };
  wire [NUM_EV*UNIT_W-1:0] ev_unit = {`SMN_UNIT_DMA, `SMN_UNIT_CMDQ};
  wire [NUM_EV*AW-1:0] ev_addr = {
    {(AW - 4) {1'b0}}, ev_word[1], 3'b000, {(AW - 4) {1'b0}}, ev_word[0], 3'b000
  };
  wire [31:0] cfg_watchdog = {29'd0, cfg_watchdog_low};

  logic [NUM_EV-1:0] ev_ready;
  logic job_restart;
  logic erw_req_valid;
  logic [`SMN_SPAD_AW-1:0] erw_req_addr;
  logic engine_abort;
  logic write_gate_open;
  logic engine_rst_n;
  logic engine_halted;
  logic engine_resetting;
  logic retire_valid;
  logic [`SMN_STATUS_W-1:0] retire_status;
  logic [7:0] retire_attempts;
  logic retire_record;
  logic [UNIT_W-1:0] retire_fault_unit;
  logic [CODE_W-1:0] retire_fault_code;
  logic [AW-1:0] retire_fault_addr;
  logic flog_valid;
  logic [UNIT_W-1:0] flog_unit;
  logic [`SMN_CLASS_W-1:0] flog_class;
  logic [CODE_W-1:0] flog_code;
  logic [AW-1:0] flog_addr;
  logic [`SMN_TAG_W-1:0] flog_job;
  logic [7:0] flog_attempt;
  logic flog_secondary;

  smn_errmgr #(
      .NUM_EV(NUM_EV)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ev_valid         (ev_valid),
      .ev_code          (ev_code),
      .ev_unit          (ev_unit),
      .ev_addr          (ev_addr),
      .ev_ready         (ev_ready),
      .ev_dropped       (ev_dropped),
      .cfg_retry_limit  (cfg_retry_limit),
      .cfg_watchdog     (cfg_watchdog),
      .sw_abort         (sw_abort),
      .sw_engine_reset  (sw_engine_reset),
      .job_active       (job_active),
      .job_tag          ('0),
      .job_end          (job_end),
      .job_restart      (job_restart),
      .cmdq_idle        (unit_idle[0]),
      .cmdproc_idle     (unit_idle[1]),
      .dma_idle         (unit_idle[2]),
      .array_idle       (unit_idle[3]),
      .accum_idle       (unit_idle[4]),
      .requant_idle     (unit_idle[5]),
      .spad_idle        (unit_idle[6]),
      .sweep_done       (sweep_done),
      .erw_req_valid    (erw_req_valid),
      .erw_req_ready    (erw_req_ready),
      .erw_req_addr     (erw_req_addr),
      .engine_abort     (engine_abort),
      .write_gate_open  (write_gate_open),
      .engine_rst_n     (engine_rst_n),
      .engine_halted    (engine_halted),
      .engine_resetting (engine_resetting),
      .retire_valid     (retire_valid),
      .retire_status    (retire_status),
      .retire_attempts  (retire_attempts),
      .retire_record    (retire_record),
      .retire_fault_unit(retire_fault_unit),
      .retire_fault_code(retire_fault_code),
      .retire_fault_addr(retire_fault_addr),
      .retire_done      (retire_done),
      .flog_valid       (flog_valid),
      .flog_unit        (flog_unit),
      .flog_class       (flog_class),
      .flog_code        (flog_code),
      .flog_addr        (flog_addr),
      .flog_job         (flog_job),
      .flog_attempt     (flog_attempt),
      .flog_secondary   (flog_secondary)
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // events taken this cycle with the entry each is logged with; an engine
  // fault taken during the sweep of an engine reset is logged as a reset fault
  logic [SOURCES-1:0] taken;
  logic [ENTRY_W-1:0] entry [SOURCES];

  always_comb begin
    for (int source = 0; source < NUM_EV; source++) begin
      logic [CODE_W-1:0] code;
      code = ev_code[source*CODE_W+:CODE_W];
      taken[source] = ev_valid[source] && ev_ready[source] && (code[6:4] != `SMN_CLASS_CORRECTED);
      if (dut.sweeping && code[6:4] >= `SMN_CLASS_ENGINE) code = `SMN_EV_RESET_FAULT;
      entry[source] = {code, ev_unit[source*UNIT_W+:UNIT_W], ev_addr[source*AW+:AW]};
    end
    taken[NUM_EV] = dut.in_valid[NUM_EV];
    entry[NUM_EV] = {`SMN_EV_WATCHDOG, `SMN_UNIT_ERRMGR, {AW{1'b0}}};
  end

  // events taken and not yet logged, and one watched event with the number
  // of events ahead of it, lower sources first within a cycle
  logic [COUNT_W-1:0] pending_reg;
  logic               armed_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [ENTRY_W-1:0] watched_reg;
  logic [COUNT_W-1:0] taken_now;
  logic [COUNT_W-1:0] below;

  always_comb begin
    taken_now = '0;
    below = '0;
    for (int source = 0; source < SOURCES; source++) begin
      taken_now = taken_now + COUNT_W'(taken[source]);
      if (source < int'(watch_source)) below = below + COUNT_W'(taken[source]);
    end
  end

  wire watch_now = watch && (watch_source < SOURCES) && taken[watch_source];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
      armed_reg   <= 1'b0;
    end else begin
      pending_reg <= pending_reg + taken_now - COUNT_W'(flog_valid);
      if (armed_reg) begin
        if (flog_valid) begin
          if (ahead_reg == '0) armed_reg <= 1'b0;
          else ahead_reg <= ahead_reg - 1'b1;
        end
      end else if (watch_now) begin
        armed_reg   <= 1'b1;
        ahead_reg   <= pending_reg - COUNT_W'(flog_valid) + below;
        watched_reg <= entry[watch_source];
      end
    end
  end

  // events held in the log pipeline: the entry on the output, the bundle
  // being emitted and the bundles queued behind it
  logic [COUNT_W-1:0] held;
  logic               bundles_full;
  always_comb begin
    bundles_full = 1'b1;
    held = COUNT_W'(flog_valid) + COUNT_W'($countones(dut.cur_valid_reg));
    for (int index = 0; index < 4; index++) begin
      if (index < int'(dut.queue_count_reg)) begin
        held = held + COUNT_W'($countones(dut.queue_valid_reg[2'(dut.queue_read_reg+index)]));
        if (dut.queue_valid_reg[2'(dut.queue_read_reg+index)] == '0) bundles_full = 1'b0;
      end
    end
  end

  // write gate of a faulted attempt
  logic faulted_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) faulted_reg <= 1'b0;
    else if (job_restart || retire_valid) faulted_reg <= 1'b0;
    else if (dut.job_running && ((|dut.in_drain_fault) || dut.watchdog_fire)) faulted_reg <= 1'b1;
  end

  generate
    if (CHECK_LOG) begin : g_log
      always_ff @(posedge clk) begin
        if (!init_reg && rst_n) begin
          a_none_invented : assert (!flog_valid || pending_reg != '0);
          a_no_gap : assert (pending_reg == '0 || flog_valid);
          a_logged_once :
          assert (!(armed_reg && ahead_reg == '0 && flog_valid) ||
              {flog_code, flog_unit, flog_addr} == watched_reg);
          a_kept : assert (!armed_reg || ahead_reg < pending_reg);
          a_held : assert (held == pending_reg);
          a_queue_behind : assert (dut.queue_count_reg == '0 || dut.cur_valid_reg != '0);
          a_bundles_full : assert (bundles_full);
          a_queue_pointers :
          assert (dut.queue_count_reg <= 3'd4 &&
              dut.queue_write_reg == 2'(dut.queue_read_reg + dut.queue_count_reg));
        end
      end
    end
    if (CHECK_GATE) begin : g_gate
      always_ff @(posedge clk) begin
        if (!init_reg && rst_n) begin
          a_gate_closed : assert (!faulted_reg || job_restart || retire_valid || !write_gate_open);
        end
      end
    end
    // the manual closes the gate in the cycle after the watchdog fires,
    // also while the log has no room for its event
    if (CHECK_WATCHDOG) begin : g_watchdog
      logic fired_reg;
      always_ff @(posedge clk) fired_reg <= rst_n && dut.job_running && dut.watchdog_fire;
      always_ff @(posedge clk) begin
        if (!init_reg && rst_n) begin
          a_watchdog_closes : assert (!fired_reg || !write_gate_open);
        end
      end
    end
  endgenerate

endmodule
