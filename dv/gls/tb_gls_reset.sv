`timescale 1ns / 1ps

`include "smn_defs.vh"

module tb_gls_reset;

  parameter int RESET_CYCLES = 8;
  parameter int IDLE_CYCLES = 3000;

  localparam int CONTROLS = 12;
  localparam int HANDSHAKES = 10;
  localparam int OUTPUT_BITS = 463;

  // the clock starts high, so RESET_CYCLES=0 leaves reset before the first edge
  logic         clk = 1'b1;
  logic         rst_n = 1'b0;

  logic [ 11:0] s_axil_awaddr = '0;
  logic [  2:0] s_axil_awprot = '0;
  logic         s_axil_awvalid = 1'b0;
  wire          s_axil_awready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  wire          s_axil_wready;
  wire  [  1:0] s_axil_bresp;
  wire          s_axil_bvalid;
  logic         s_axil_bready = 1'b1;
  logic [ 11:0] s_axil_araddr = '0;
  logic [  2:0] s_axil_arprot = '0;
  logic         s_axil_arvalid = 1'b0;
  wire          s_axil_arready;
  wire  [ 31:0] s_axil_rdata;
  wire  [  1:0] s_axil_rresp;
  wire          s_axil_rvalid;
  logic         s_axil_rready = 1'b1;

  wire  [  2:0] m_axi_awid;
  wire  [ 39:0] m_axi_awaddr;
  wire  [  7:0] m_axi_awlen;
  wire  [  2:0] m_axi_awsize;
  wire  [  1:0] m_axi_awburst;
  wire  [  3:0] m_axi_awcache;
  wire  [  2:0] m_axi_awprot;
  wire          m_axi_awvalid;
  logic         m_axi_awready = 1'b1;
  wire  [255:0] m_axi_wdata;
  wire  [ 31:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  logic         m_axi_wready = 1'b1;
  logic [  2:0] m_axi_bid = '0;
  logic [  1:0] m_axi_bresp = '0;
  logic         m_axi_bvalid = 1'b0;
  wire          m_axi_bready;
  wire  [  2:0] m_axi_arid;
  wire  [ 39:0] m_axi_araddr;
  wire  [  7:0] m_axi_arlen;
  wire  [  2:0] m_axi_arsize;
  wire  [  1:0] m_axi_arburst;
  wire  [  3:0] m_axi_arcache;
  wire  [  2:0] m_axi_arprot;
  wire          m_axi_arvalid;
  logic         m_axi_arready = 1'b1;
  logic [  2:0] m_axi_rid = '0;
  logic [255:0] m_axi_rdata = '0;
  logic [  1:0] m_axi_rresp = '0;
  logic         m_axi_rlast = 1'b0;
  logic         m_axi_rvalid = 1'b0;
  wire          m_axi_rready;
  wire          irq_done;
  wire          irq_fault;

  smn_npu_top u_dut (.*);

  always #1.25 clk = !clk;

  // every valid, ready and interrupt output, the last two outside reset only
  wire [CONTROLS-1:0] control = {
    irq_fault,
    irq_done,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready
  };

  function automatic string control_name(int index);
    case (index)
      0: return "s_axil_awready";
      1: return "s_axil_wready";
      2: return "s_axil_bvalid";
      3: return "s_axil_arready";
      4: return "s_axil_rvalid";
      5: return "m_axi_awvalid";
      6: return "m_axi_wvalid";
      7: return "m_axi_bready";
      8: return "m_axi_arvalid";
      9: return "m_axi_rready";
      10: return "irq_done";
      11: return "irq_fault";
      default: return "?";
    endcase
  endfunction

  wire [OUTPUT_BITS-1:0] outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_rready,
    irq_done,
    irq_fault
  };

  function automatic int unknown_bits(logic [OUTPUT_BITS-1:0] value);
    int count = 0;
    for (int bit_index = 0; bit_index < OUTPUT_BITS; bit_index++) begin
      if ($isunknown(value[bit_index])) count++;
    end
    return count;
  endfunction

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h00c;
  localparam logic [31:0] ID_VALUE = `SMN_ID_VALUE;
  localparam int READ_LIMIT = 64;

  int failures = 0;

  // register read, started and ended away from the clock edges
  task automatic register_read(input logic [11:0] address, output logic [31:0] data,
                               output logic [1:0] response, output bit answered);
    int waited = 0;
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    #0.1;
    while (s_axil_arready !== 1'b1 && waited < READ_LIMIT) begin
      @(posedge clk);
      #1.0;
      waited++;
    end
    @(posedge clk);
    #1.0;
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && waited < READ_LIMIT) begin
      @(posedge clk);
      #1.0;
      waited++;
    end
    data = s_axil_rdata;
    response = s_axil_rresp;
    answered = waited < READ_LIMIT;
    @(posedge clk);
    #1.0;
  endtask

  task automatic check_read(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] response;
    bit          answered;
    register_read(address, data, response, answered);
    $display("read 0x%03h: data %h response %b", address, data, response);
    if (!answered) begin
      $error("no answer to the read of 0x%03h within %0d cycles", address, READ_LIMIT);
      failures++;
    end else if (response !== 2'b00 || data !== expected) begin
      $error("read of 0x%03h gave %h with response %b, expected %h", address, data, response,
             expected);
      failures++;
    end
  endtask

  int late_unknown[CONTROLS];
  int first_late[CONTROLS];

  initial begin
    int start_unknown;

    // start state
    #0.1;
    start_unknown = unknown_bits(outputs);
    $display("unknown output bits at the start: %0d of %0d", start_unknown, OUTPUT_BITS);
    if (start_unknown == 0) begin
      $error("every output is known before the first clock, so the start was not unknown");
      failures++;
    end

    // reset
    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #1.0;
      for (int index = 0; index < HANDSHAKES; index++) begin
        if (control[index] !== 1'b0) begin
          $error("%s is %b in reset cycle %0d", control_name(index), control[index], cycle);
          failures++;
        end
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset held for %0d cycles", RESET_CYCLES);

    // first cycle after reset
    #1.0;
    for (int index = 0; index < CONTROLS; index++) begin
      if ($isunknown(control[index])) begin
        $error("%s is %b in the first cycle after reset", control_name(index), control[index]);
        failures++;
      end
      $display("first cycle: %s %b", control_name(index), control[index]);
    end
    $display("first cycle: %0d unknown output bits in all", unknown_bits(outputs));

    // register port straight after reset
    check_read(REG_ID, ID_VALUE);

    // idle inputs through the sweep
    for (int index = 0; index < CONTROLS; index++) begin
      late_unknown[index] = 0;
      first_late[index] = 0;
    end
    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      #1.0;
      for (int index = 0; index < CONTROLS; index++) begin
        if ($isunknown(control[index])) begin
          if (late_unknown[index] == 0) first_late[index] = cycle;
          late_unknown[index]++;
        end
      end
    end
    for (int index = 0; index < CONTROLS; index++) begin
      $display("idle: %s unknown in %0d of %0d cycles", control_name(index), late_unknown[index],
               IDLE_CYCLES);
      if (late_unknown[index] != 0) begin
        $error("%s is unknown from idle cycle %0d", control_name(index), first_late[index]);
        failures++;
      end
    end

    // sweep finished, nothing else set
    check_read(REG_STATUS, 32'h0000_0001);

    if (failures == 0) begin
      $display("PASS tb_gls_reset");
    end else begin
      $display("FAIL tb_gls_reset: %0d checks failed", failures);
    end
    $finish;
  end

endmodule
