`include "smn_defs.vh"

module smn_regs_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_axil_awvalid,
    input wire                       s_axil_awready,
    input wire                       s_axil_wready,
    input wire                       s_axil_bvalid,
    input wire                       s_axil_bready,
    input wire [                1:0] s_axil_bresp,
    input wire                       s_axil_arvalid,
    input wire                       s_axil_arready,
    input wire                       s_axil_rvalid,
    input wire                       s_axil_rready,
    input wire [                1:0] s_axil_rresp,
    input wire [               31:0] s_axil_rdata,
    input wire                       cfg_enable,
    input wire                       job_active,
    input wire                       ring_reset,
    input wire [`SMN_RING_IDX_W-1:0] ring_tail,
    input wire [`SMN_RING_IDX_W-1:0] cfg_ring_size,
    input wire [                1:0] irq_status_reg,
    input wire [                1:0] irq_enable_reg,
    input wire                       irq_done,
    input wire                       irq_fault,
    input wire                       flog_valid,
    input wire [               31:0] fault_count_reg,
    input wire [               31:0] fault_ack_reg,
    input wire [               31:0] fault_lost_reg,
    input wire [               27:0] count_high_prev_reg,
    input wire [               31:0] fault_dropped_reg,
    input wire [                3:0] fault_dropped_inc
);

  // reset
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  valid_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);

  // response channels
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  write_response_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == `SMN_RESP_OKAY);
  read_response_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == `SMN_RESP_OKAY);

  // ring
  tail_inside_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_tail == '0 || ring_tail < cfg_ring_size);
  ring_reset_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ring_reset |-> !cfg_enable && !job_active);

  // interrupts and log
  irq_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_done == (irq_status_reg[`SMN_IRQ_DONE] && irq_enable_reg[`SMN_IRQ_DONE]) &&
      irq_fault == (irq_status_reg[`SMN_IRQ_FAULT] && irq_enable_reg[`SMN_IRQ_FAULT]));
  fault_sets_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      flog_valid |=> irq_status_reg[`SMN_IRQ_FAULT]);
  fault_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) flog_valid |=> fault_count_reg == $past(
      fault_count_reg
  ) + 32'd1);

  // every fault is logged or counted
  lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) flog_valid |=> fault_lost_reg == $past(
      fault_lost_reg
  ) + {31'd0, ($past(
      fault_count_reg
  ) - $past(
      fault_ack_reg
  )) >= 32'd16});
  count_high_prev_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_high_prev_reg == fault_count_reg[31:4] - 28'd1);
  lost_only_with_log :
  assert property (@(posedge clk) disable iff (!rst_n) !flog_valid |=> $stable(fault_lost_reg));
  dropped_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fault_dropped_reg == $past(
      fault_dropped_reg
  ) + {28'd0, $past(
      fault_dropped_inc
  )});

  // coverage
  log_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) flog_valid && fault_count_reg - fault_ack_reg >= 32'd16);
  write_while_b_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready && s_axil_awvalid && s_axil_awready);
  read_with_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready && s_axil_awvalid && s_axil_awready);

endmodule

bind smn_regs smn_regs_chk u_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rresp       (s_axil_rresp),
    .s_axil_rdata       (s_axil_rdata),
    .cfg_enable         (cfg_enable),
    .job_active         (job_active),
    .ring_reset         (ring_reset),
    .ring_tail          (ring_tail),
    .cfg_ring_size      (cfg_ring_size),
    .irq_status_reg     (irq_status_reg),
    .irq_enable_reg     (irq_enable_reg),
    .irq_done           (irq_done),
    .irq_fault          (irq_fault),
    .flog_valid         (flog_valid),
    .fault_count_reg    (fault_count_reg),
    .fault_ack_reg      (fault_ack_reg),
    .fault_lost_reg     (fault_lost_reg),
    .count_high_prev_reg(count_high_prev_reg),
    .fault_dropped_reg  (fault_dropped_reg),
    .fault_dropped_inc  (fault_dropped_inc)
);
