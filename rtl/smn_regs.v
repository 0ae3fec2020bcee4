`include "smn_defs.vh"

module smn_regs (
    input wire clk,
    input wire rst_n,

    input  wire [  `SMN_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [  `SMN_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`SMN_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [               1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [  `SMN_AXIL_AW-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [  `SMN_AXIL_DW-1:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,

    input wire [ 7:0] build_num_pe,
    input wire [ 7:0] build_pe_mults,
    input wire [15:0] build_spad_depth,

    output wire                       cfg_enable,
    output wire [    `SMN_AXI_AW-1:0] cfg_ring_base,
    output wire [`SMN_RING_IDX_W-1:0] cfg_ring_size,
    output wire [`SMN_RING_IDX_W-1:0] ring_tail,
    output wire                       ring_reset,
    input  wire [`SMN_RING_IDX_W-1:0] ring_head,
    input  wire                       ring_advance,
    input  wire [`SMN_RING_IDX_W-1:0] ring_head_next,
    output wire [                7:0] cfg_retry_limit,
    output wire [               31:0] cfg_watchdog,
    output wire [               31:0] cfg_axi_timeout,
    output wire                       sw_engine_reset,
    output wire                       sw_abort,

    input wire sweep_done,
    input wire job_active,
    input wire engine_halted,
    input wire engine_resetting,

    input wire                     retire_done,
    input wire [`SMN_STATUS_W-1:0] retire_done_status,
    input wire [   `SMN_TAG_W-1:0] retire_done_tag,
    input wire [              7:0] retire_done_retries,
    input wire [  `SMN_UNIT_W-1:0] retire_done_fault_unit,
    input wire [  `SMN_CODE_W-1:0] retire_done_fault_code,

    input wire [               7:0] sat_inc,
    input wire [               3:0] ecc_corr_inc,
    input wire [  `SMN_SPAD_AW-1:0] ecc_corr_addr,
    input wire                      array_busy,
    input wire                      gemm_active,
    input wire [`SMN_EV_DROP_W-1:0] fault_dropped_inc,
    input wire                      flog_valid,
    input wire [   `SMN_UNIT_W-1:0] flog_unit,
    input wire [  `SMN_CLASS_W-1:0] flog_class,
    input wire [   `SMN_CODE_W-1:0] flog_code,
    input wire [   `SMN_AXI_AW-1:0] flog_addr,
    input wire [    `SMN_TAG_W-1:0] flog_job,
    input wire [               7:0] flog_attempt,
    input wire                      flog_secondary,

    output wire irq_done,
    output wire irq_fault
);

  localparam AW = `SMN_AXI_AW;
  localparam IDX_W = `SMN_RING_IDX_W;
  localparam WORD_AW = `SMN_AXIL_AW - 2;
  localparam LOG_DEPTH = `SMN_FAULT_LOG_DEPTH;
  localparam LOG_AW = `SMN_FAULT_LOG_AW;
  localparam BASE_LSB = 6;
  localparam BASE_HI_W = AW - 32;
  localparam COAL_COUNT_W = 16;
  localparam [31:0] RETRY_LIMIT_RESET = `SMN_RETRY_LIMIT_RESET;
  localparam [31:0] COAL_COUNT_RESET = `SMN_COAL_COUNT_RESET;

  // write channel
  reg                     aw_held_reg;
  reg  [     WORD_AW-1:0] aw_word_reg;
  reg                     w_held_reg;
  reg  [            31:0] w_data_reg;
  reg  [             3:0] w_strb_reg;
  reg                     b_valid_reg;

  // read channel
  reg                     r_valid_reg;
  reg  [            31:0] r_data_reg;

  // configuration
  reg                     enable_reg;
  reg  [          AW-1:0] ring_base_reg;
  reg  [       IDX_W-1:0] ring_size_reg;
  reg  [       IDX_W-1:0] ring_tail_reg;
  reg  [             7:0] retry_limit_reg;
  reg  [            31:0] watchdog_reg;
  reg  [            31:0] axi_timeout_reg;
  reg                     sw_engine_reset_reg;
  reg                     sw_abort_reg;

  // interrupts
  reg  [             1:0] irq_status_reg;
  reg  [             1:0] irq_enable_reg;
  reg  [COAL_COUNT_W-1:0] coal_count_reg;
  reg  [            31:0] coal_timeout_reg;
  reg  [COAL_COUNT_W-1:0] coal_pending_reg;
  reg  [            31:0] coal_wait_reg;

  // job results and counters
  reg  [            31:0] last_status_reg;
  reg  [            31:0] last_tag_reg;
  reg  [            31:0] jobs_done_reg;
  reg  [            31:0] sat_total_reg;
  reg  [            31:0] ecc_corr_reg;
  reg  [`SMN_SPAD_AW-1:0] ecc_addr_reg;
  reg  [            31:0] array_busy_reg;
  reg  [            31:0] gemm_cycles_reg;
  reg  [            31:0] job_cycles_reg;

  // fault log
  reg  [            31:0] fault_count_reg;
  reg  [      LOG_AW-1:0] fault_sel_reg;
  reg  [   LOG_DEPTH-1:0] log_valid_reg;
  reg  [ `SMN_UNIT_W-1:0] log_unit_reg         [0:LOG_DEPTH-1];
  reg  [`SMN_CLASS_W-1:0] log_class_reg        [0:LOG_DEPTH-1];
  reg                     log_secondary_reg    [0:LOG_DEPTH-1];
  reg  [ `SMN_CODE_W-1:0] log_code_reg         [0:LOG_DEPTH-1];
  reg  [             7:0] log_attempt_reg      [0:LOG_DEPTH-1];
  reg  [          AW-1:0] log_addr_reg         [0:LOG_DEPTH-1];
  reg  [  `SMN_TAG_W-1:0] log_job_reg          [0:LOG_DEPTH-1];

  // protection is ignored and only whole words are addressed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             9:0] unused_axil;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    aw_take;
  wire                    w_take;
  wire                    aw_have;
  wire                    w_have;
  wire                    write_fire;
  wire [`SMN_AXIL_AW-1:0] write_word;
  wire [            31:0] write_data;
  wire [             3:0] write_strb;
  wire [            31:0] write_mask;
  wire                    ring_writable;
  wire                    ar_take;
  reg  [            31:0] read_data;

  wire                    write_ctrl;
  wire                    write_irq_status;
  wire                    write_ring_size;
  wire                    write_ring_tail;
  wire                    tail_accepted;
  wire                    written_on_head;
  wire                    kept_on_head;
  wire                    tail_follows_head;
  // merged words are wider than the fields they update
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            31:0] tail_written;
  wire [            31:0] base_lo_written;
  wire [            31:0] base_hi_written;
  wire [            31:0] size_written;
  wire [            31:0] retry_written;
  wire [            31:0] watchdog_written;
  wire [            31:0] axi_timeout_written;
  wire [            31:0] irq_enable_written;
  wire [            31:0] coal_count_written;
  wire [            31:0] coal_timeout_written;
  wire [            31:0] fault_sel_written;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [  COAL_COUNT_W:0] coal_sum;
  wire [COAL_COUNT_W-1:0] coal_threshold;
  wire                    coal_count_hit;
  wire                    coal_timeout_hit;
  wire                    coal_fire;
  wire [             1:0] irq_set;
  wire [             1:0] irq_clear;
  wire [      LOG_AW-1:0] log_slot;

  // the ready outputs are gated by rst_n itself so that the port refuses
  // transfers during reset and still takes one in the first cycle after it
  assign s_axil_awready = rst_n && !aw_held_reg;
  assign s_axil_wready = rst_n && !w_held_reg;
  assign s_axil_arready = rst_n && !r_valid_reg;
  assign s_axil_bvalid = rst_n && b_valid_reg;
  assign s_axil_bresp = `SMN_RESP_OKAY;
  assign s_axil_rvalid = rst_n && r_valid_reg;
  assign s_axil_rresp = `SMN_RESP_OKAY;
  assign s_axil_rdata = r_data_reg;

  assign unused_axil = {
    s_axil_awprot, s_axil_arprot, s_axil_awaddr[1], s_axil_awaddr[0], s_axil_araddr[1:0]
  };

  // write handshake
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign aw_have = aw_held_reg || aw_take;
  assign w_have = w_held_reg || w_take;
  assign write_fire = aw_have && w_have && !b_valid_reg;
  assign write_word = {aw_held_reg ? aw_word_reg : s_axil_awaddr[`SMN_AXIL_AW-1:2], 2'b00};
  assign write_data = w_held_reg ? w_data_reg : s_axil_wdata;
  assign write_strb = w_held_reg ? w_strb_reg : s_axil_wstrb;
  assign write_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (write_fire) begin
        aw_held_reg <= 1'b0;
      end else if (aw_take) begin
        aw_held_reg <= 1'b1;
      end
      if (write_fire) begin
        w_held_reg <= 1'b0;
      end else if (w_take) begin
        w_held_reg <= 1'b1;
      end
      if (write_fire) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_word_reg <= s_axil_awaddr[`SMN_AXIL_AW-1:2];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // write decode
  assign ring_writable = !enable_reg && !job_active;
  assign write_ctrl = write_fire && (write_word == `SMN_REG_CTRL);
  assign write_irq_status = write_fire && (write_word == `SMN_REG_IRQ_STATUS);
  assign write_ring_size = write_fire && (write_word == `SMN_REG_RING_SIZE) && ring_writable;
  assign write_ring_tail = write_fire && (write_word == `SMN_REG_RING_TAIL);
  assign tail_written = merge({16'd0, ring_tail_reg}, write_data, write_mask);
  assign size_written = merge({16'd0, ring_size_reg}, write_data, write_mask);
  assign base_lo_written = merge(ring_base_reg[31:0], write_data, write_mask);
  assign base_hi_written = merge(
      {{(32 - BASE_HI_W) {1'b0}}, ring_base_reg[AW-1:32]}, write_data, write_mask
  );
  assign retry_written = merge({24'd0, retry_limit_reg}, write_data, write_mask);
  assign watchdog_written = merge(watchdog_reg, write_data, write_mask);
  assign axi_timeout_written = merge(axi_timeout_reg, write_data, write_mask);
  assign irq_enable_written = merge({30'd0, irq_enable_reg}, write_data, write_mask);
  assign coal_count_written = merge({16'd0, coal_count_reg}, write_data, write_mask);
  assign coal_timeout_written = merge(coal_timeout_reg, write_data, write_mask);
  assign fault_sel_written = merge({28'd0, fault_sel_reg}, write_data, write_mask);

  // A tail on the retiring slot would read as a full ring once the head passes
  // it, so the tail advances with the head. The compare uses the tail after
  // this cycle's write, because the write can land on that slot. Both tails
  // are compared with the head beside the range check, so the check only
  // selects a result.
  assign tail_accepted = write_ring_tail && (tail_written[IDX_W-1:0] < ring_size_reg);
  assign written_on_head = tail_written[IDX_W-1:0] == ring_head;
  assign kept_on_head = ring_tail_reg == ring_head;
  assign tail_follows_head = ring_advance && (tail_accepted ? written_on_head : kept_on_head);

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // configuration registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg          <= 1'b0;
      ring_base_reg       <= {AW{1'b0}};
      ring_size_reg       <= {IDX_W{1'b0}};
      ring_tail_reg       <= {IDX_W{1'b0}};
      retry_limit_reg     <= RETRY_LIMIT_RESET[7:0];
      watchdog_reg        <= `SMN_WATCHDOG_RESET;
      axi_timeout_reg     <= `SMN_AXI_TIMEOUT_RESET;
      sw_engine_reset_reg <= 1'b0;
      sw_abort_reg        <= 1'b0;
      irq_enable_reg      <= 2'b00;
      coal_count_reg      <= COAL_COUNT_RESET[COAL_COUNT_W-1:0];
      coal_timeout_reg    <= 32'd0;
      fault_sel_reg       <= {LOG_AW{1'b0}};
    end else begin
      sw_engine_reset_reg <= write_ctrl && write_strb[0] && write_data[`SMN_CTRL_ENGINE_RESET];
      sw_abort_reg        <= write_ctrl && write_strb[0] && write_data[`SMN_CTRL_ABORT];
      if (write_ctrl && write_strb[0]) begin
        enable_reg <= write_data[`SMN_CTRL_ENABLE];
      end
      if (write_fire && ring_writable && write_word == `SMN_REG_RING_BASE_LO) begin
        ring_base_reg[31:BASE_LSB] <= base_lo_written[31:BASE_LSB];
      end
      if (write_fire && ring_writable && write_word == `SMN_REG_RING_BASE_HI) begin
        ring_base_reg[AW-1:32] <= base_hi_written[BASE_HI_W-1:0];
      end
      if (write_ring_size) begin
        ring_size_reg <= size_written[IDX_W-1:0];
        ring_tail_reg <= {IDX_W{1'b0}};
      end else if (tail_follows_head) begin
        ring_tail_reg <= ring_head_next;
      end else if (tail_accepted) begin
        ring_tail_reg <= tail_written[IDX_W-1:0];
      end
      if (write_fire) begin
        case (write_word)
          `SMN_REG_RETRY_LIMIT: retry_limit_reg <= retry_written[7:0];
          `SMN_REG_WATCHDOG: watchdog_reg <= watchdog_written;
          `SMN_REG_AXI_TIMEOUT: axi_timeout_reg <= axi_timeout_written;
          `SMN_REG_IRQ_ENABLE: irq_enable_reg <= irq_enable_written[1:0];
          `SMN_REG_COAL_COUNT: coal_count_reg <= coal_count_written[COAL_COUNT_W-1:0];
          `SMN_REG_COAL_TIMEOUT: coal_timeout_reg <= coal_timeout_written;
          `SMN_REG_FAULT_SEL: fault_sel_reg <= fault_sel_written[LOG_AW-1:0];
          default: ;
        endcase
      end
    end
  end

  // interrupt coalescing
  assign coal_sum = {1'b0, coal_pending_reg} + {{COAL_COUNT_W{1'b0}}, retire_done};
  assign coal_threshold = (coal_count_reg == {COAL_COUNT_W{1'b0}}) ?
      {{(COAL_COUNT_W - 1) {1'b0}}, 1'b1} : coal_count_reg;
  assign coal_count_hit = coal_sum >= {1'b0, coal_threshold};
  assign coal_timeout_hit = (coal_timeout_reg != 32'd0) && (coal_pending_reg != {COAL_COUNT_W{1'b0}}) &&
      (coal_wait_reg >= coal_timeout_reg);
  assign coal_fire = (coal_sum != {(COAL_COUNT_W + 1) {1'b0}}) && (coal_count_hit || coal_timeout_hit);

  always @(posedge clk) begin
    if (!rst_n) begin
      coal_pending_reg <= {COAL_COUNT_W{1'b0}};
      coal_wait_reg    <= 32'd0;
    end else if (coal_fire) begin
      coal_pending_reg <= {COAL_COUNT_W{1'b0}};
      coal_wait_reg    <= 32'd0;
    end else begin
      coal_pending_reg <= coal_sum[COAL_COUNT_W-1:0];
      if (coal_pending_reg == {COAL_COUNT_W{1'b0}}) begin
        coal_wait_reg <= {31'd0, retire_done};
      end else if (coal_wait_reg != 32'hffff_ffff) begin
        coal_wait_reg <= coal_wait_reg + 32'd1;
      end
    end
  end

  // interrupt status, a set wins over a clear in the same cycle
  assign irq_set   = {flog_valid, coal_fire};
  assign irq_clear = write_irq_status && write_strb[0] ? write_data[1:0] : 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= 2'b00;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
    end
  end

  assign irq_done  = irq_status_reg[`SMN_IRQ_DONE] && irq_enable_reg[`SMN_IRQ_DONE];
  assign irq_fault = irq_status_reg[`SMN_IRQ_FAULT] && irq_enable_reg[`SMN_IRQ_FAULT];

  // job results
  always @(posedge clk) begin
    if (!rst_n) begin
      last_status_reg <= 32'd0;
      last_tag_reg    <= 32'd0;
      jobs_done_reg   <= 32'd0;
    end else if (retire_done) begin
      last_status_reg <= {
        4'd0,
        retire_done_fault_unit,
        retire_done_fault_code,
        retire_done_retries,
        retire_done_status
      };
      last_tag_reg <= retire_done_tag;
      jobs_done_reg <= jobs_done_reg + 32'd1;
    end
  end

  // counters
  always @(posedge clk) begin
    if (!rst_n) begin
      sat_total_reg   <= 32'd0;
      ecc_corr_reg    <= 32'd0;
      ecc_addr_reg    <= {`SMN_SPAD_AW{1'b0}};
      array_busy_reg  <= 32'd0;
      gemm_cycles_reg <= 32'd0;
      job_cycles_reg  <= 32'd0;
    end else begin
      sat_total_reg   <= sat_total_reg + {24'd0, sat_inc};
      ecc_corr_reg    <= ecc_corr_reg + {28'd0, ecc_corr_inc};
      array_busy_reg  <= array_busy_reg + {31'd0, array_busy};
      gemm_cycles_reg <= gemm_cycles_reg + {31'd0, gemm_active};
      job_cycles_reg  <= job_cycles_reg + {31'd0, job_active};
      if (ecc_corr_inc != 4'd0) begin
        ecc_addr_reg <= ecc_corr_addr;
      end
    end
  end

  // fault log, full once LOG_DEPTH faults are unacknowledged
  localparam HIGH_W = 32 - LOG_AW;

  reg  [      31:0] fault_ack_reg;
  reg  [      31:0] fault_lost_reg;
  reg  [      31:0] fault_dropped_reg;
  reg  [HIGH_W-1:0] count_high_prev_reg;
  wire              low_ahead;
  wire              log_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_ack_reg <= 32'd0;
    end else if (write_fire && write_word == `SMN_REG_FAULT_ACK) begin
      fault_ack_reg <= merge(fault_ack_reg, write_data, write_mask);
    end
  end

  // FAULT_COUNT is less than LOG_DEPTH above FAULT_ACK where their upper bits
  // are equal and the count's low bits are not below, or where the count's
  // upper bits are one higher and its low bits are below. count_high_prev_reg
  // holds the upper bits less one, which keeps a subtract out of this test.
  assign log_slot = fault_count_reg[LOG_AW-1:0];
  assign low_ahead = (fault_count_reg[LOG_AW-1:0] >= fault_ack_reg[LOG_AW-1:0]);
  assign log_full = low_ahead ? (fault_count_reg[31:LOG_AW] != fault_ack_reg[31:LOG_AW]) :
      (count_high_prev_reg != fault_ack_reg[31:LOG_AW]);

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_count_reg     <= 32'd0;
      count_high_prev_reg <= {HIGH_W{1'b1}};
      fault_lost_reg      <= 32'd0;
      fault_dropped_reg   <= 32'd0;
      log_valid_reg       <= {LOG_DEPTH{1'b0}};
    end else begin
      fault_dropped_reg <= fault_dropped_reg + {{(32 - `SMN_EV_DROP_W) {1'b0}}, fault_dropped_inc};
      if (flog_valid) begin
        fault_count_reg         <= fault_count_reg + 32'd1;
        log_valid_reg[log_slot] <= 1'b1;
        if (log_slot == {LOG_AW{1'b1}}) begin
          count_high_prev_reg <= fault_count_reg[31:LOG_AW];
        end
        if (log_full) begin
          fault_lost_reg <= fault_lost_reg + 32'd1;
        end
      end
    end
  end

  // entry contents are only read once their valid bit is set
  always @(posedge clk) begin
    if (flog_valid) begin
      log_unit_reg[log_slot]      <= flog_unit;
      log_class_reg[log_slot]     <= flog_class;
      log_secondary_reg[log_slot] <= flog_secondary;
      log_code_reg[log_slot]      <= flog_code;
      log_attempt_reg[log_slot]   <= flog_attempt;
      log_addr_reg[log_slot]      <= flog_addr;
      log_job_reg[log_slot]       <= flog_job;
    end
  end

  // read mux
  always @(*) begin
    read_data = 32'd0;
    case ({
      s_axil_araddr[`SMN_AXIL_AW-1:2], 2'b00
    })
      `SMN_REG_ID: read_data = `SMN_ID_VALUE;
      `SMN_REG_BUILD: read_data = {build_spad_depth, build_pe_mults, build_num_pe};
      `SMN_REG_CTRL: read_data = {31'd0, enable_reg};
      `SMN_REG_STATUS: read_data = {28'd0, engine_resetting, engine_halted, job_active, sweep_done};
      `SMN_REG_RING_BASE_LO: read_data = ring_base_reg[31:0];
      `SMN_REG_RING_BASE_HI: read_data = {{(32 - BASE_HI_W) {1'b0}}, ring_base_reg[AW-1:32]};
      `SMN_REG_RING_SIZE: read_data = {16'd0, ring_size_reg};
      `SMN_REG_RING_HEAD: read_data = {16'd0, ring_head};
      `SMN_REG_RING_TAIL: read_data = {16'd0, ring_tail_reg};
      `SMN_REG_RETRY_LIMIT: read_data = {24'd0, retry_limit_reg};
      `SMN_REG_WATCHDOG: read_data = watchdog_reg;
      `SMN_REG_AXI_TIMEOUT: read_data = axi_timeout_reg;
      `SMN_REG_IRQ_STATUS: read_data = {30'd0, irq_status_reg};
      `SMN_REG_IRQ_ENABLE: read_data = {30'd0, irq_enable_reg};
      `SMN_REG_COAL_COUNT: read_data = {16'd0, coal_count_reg};
      `SMN_REG_COAL_TIMEOUT: read_data = coal_timeout_reg;
      `SMN_REG_LAST_STATUS: read_data = last_status_reg;
      `SMN_REG_LAST_TAG: read_data = last_tag_reg;
      `SMN_REG_JOBS_DONE: read_data = jobs_done_reg;
      `SMN_REG_SAT_TOTAL: read_data = sat_total_reg;
      `SMN_REG_ECC_CORR: read_data = ecc_corr_reg;
      `SMN_REG_ECC_ADDR: read_data = {{(32 - `SMN_SPAD_AW) {1'b0}}, ecc_addr_reg};
      `SMN_REG_ARRAY_BUSY: read_data = array_busy_reg;
      `SMN_REG_GEMM_CYCLES: read_data = gemm_cycles_reg;
      `SMN_REG_JOB_CYCLES: read_data = job_cycles_reg;
      `SMN_REG_FAULT_COUNT: read_data = fault_count_reg;
      `SMN_REG_FAULT_SEL: read_data = {28'd0, fault_sel_reg};
      `SMN_REG_FAULT_INFO:
      if (log_valid_reg[fault_sel_reg]) begin
        read_data = {
          1'b1,
          7'd0,
          log_attempt_reg[fault_sel_reg],
          log_code_reg[fault_sel_reg],
          log_secondary_reg[fault_sel_reg],
          log_class_reg[fault_sel_reg],
          log_unit_reg[fault_sel_reg]
        };
      end
      `SMN_REG_FAULT_ADDR_LO:
      if (log_valid_reg[fault_sel_reg]) begin
        read_data = log_addr_reg[fault_sel_reg][31:0];
      end
      `SMN_REG_FAULT_ADDR_HI:
      if (log_valid_reg[fault_sel_reg]) begin
        read_data = {{(32 - BASE_HI_W) {1'b0}}, log_addr_reg[fault_sel_reg][AW-1:32]};
      end
      `SMN_REG_FAULT_JOB:
      if (log_valid_reg[fault_sel_reg]) begin
        read_data = log_job_reg[fault_sel_reg];
      end
      `SMN_REG_FAULT_ACK: read_data = fault_ack_reg;
      `SMN_REG_FAULT_LOST: read_data = fault_lost_reg;
      `SMN_REG_FAULT_DROPPED: read_data = fault_dropped_reg;
      default: read_data = 32'd0;
    endcase
  end

  // read response
  assign ar_take = s_axil_arvalid && s_axil_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_data_reg  <= 32'd0;
    end else if (ar_take) begin
      r_valid_reg <= 1'b1;
      r_data_reg  <= read_data;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  assign cfg_enable = enable_reg;
  assign cfg_ring_base = ring_base_reg;
  assign cfg_ring_size = ring_size_reg;
  assign ring_tail = ring_tail_reg;
  // the head clears at the edge that takes the new size
  assign ring_reset = write_ring_size;
  assign cfg_retry_limit = retry_limit_reg;
  assign cfg_watchdog = watchdog_reg;
  assign cfg_axi_timeout = axi_timeout_reg;
  assign sw_engine_reset = sw_engine_reset_reg;
  assign sw_abort = sw_abort_reg;

endmodule
