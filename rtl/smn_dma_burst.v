`include "smn_defs.vh"

module smn_dma_burst #(
    parameter ROW_W  = 16,
    parameter CHAIN  = 0,
    // rows back to back in memory
    parameter PACKED = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    cmd_valid,
    output wire                    cmd_ready,
    input  wire [ `SMN_AXI_AW-1:0] cmd_mem_addr,
    input  wire [`SMN_SPAD_AW-1:0] cmd_spad_addr,
    // row bytes are a multiple of a beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       ROW_W-1:0] cmd_row_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            15:0] cmd_rows,
    // a packed generator takes its stride from the row length
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            31:0] cmd_mem_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`SMN_SPAD_AW-1:0] cmd_spad_stride,
    output wire                    burst_valid,
    input  wire                    burst_ready,
    output wire [ `SMN_AXI_AW-1:0] burst_mem_addr,
    output wire [`SMN_SPAD_AW-1:0] burst_spad_addr,
    output wire [             3:0] burst_beats,
    output wire                    burst_last,
    output wire                    busy
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam BEAT_W = ROW_W - 5;
  localparam [BEAT_W-1:0] MAX_BEATS = `SMN_BURST_MAX_BEATS;
  localparam LOW_W = 20;

  reg                 active_reg;
  reg  [        15:0] rows_left_reg;
  reg  [  BEAT_W-1:0] row_beats_reg;
  reg  [  BEAT_W-1:0] beats_left_reg;
  reg  [     SAW-1:0] spad_stride_reg;
  reg  [      AW-1:0] row_mem_reg;
  reg  [     SAW-1:0] row_spad_reg;
  reg  [      AW-1:0] mem_reg;
  reg  [     SAW-1:0] spad_reg;

  reg                 out_valid_reg;
  reg  [      AW-1:0] out_mem_reg;
  reg  [     SAW-1:0] out_spad_reg;
  reg  [         3:0] out_beats_reg;
  reg                 out_last_reg;

  wire                take_cmd;
  wire                step;
  wire                last_step;
  wire [         7:0] beats_to_page;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  BEAT_W-1:0] row_limited;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         3:0] beats;
  wire                row_end;
  wire [        31:0] mem_stride;
  wire [     LOW_W:0] row_mem_low;
  wire [AW-LOW_W-1:0] row_mem_high;
  wire [AW-LOW_W-1:0] row_mem_high_carry;
  wire [      AW-1:0] next_row_mem;
  wire [     SAW-1:0] next_row_spad;

  // a chained generator takes the next command with the last burst of the
  // current one, which puts cmd_ready behind burst_ready
  assign step = active_reg && (!out_valid_reg || burst_ready);
  assign last_step = step && row_end && (rows_left_reg == 16'd1);
  assign cmd_ready = rst_n && (!active_reg || ((CHAIN != 0) && last_step));
  assign take_cmd = cmd_valid && cmd_ready;

  // a burst ends at the row end, after eight beats or at the 4 KiB page
  assign beats_to_page = 8'd128 - {1'b0, mem_reg[11:5]};
  assign row_limited = (beats_left_reg < MAX_BEATS) ? beats_left_reg : MAX_BEATS;
  assign beats = (beats_to_page < {4'd0, row_limited[3:0]}) ? beats_to_page[3:0] : row_limited[3:0];
  assign row_end = ({{(BEAT_W - 4) {1'b0}}, beats} == beats_left_reg);

  // The upper half of the next row address is formed for both carries out of
  // the lower half, which keeps the whole carry chain out of mem_reg's path.
  assign row_mem_low = {1'b0, row_mem_reg[LOW_W-1:0]} + {1'b0, mem_stride[LOW_W-1:0]};
  assign row_mem_high = row_mem_reg[AW-1:LOW_W] + {{(AW - 32) {1'b0}}, mem_stride[31:LOW_W]};
  assign row_mem_high_carry = row_mem_reg[AW-1:LOW_W] + {{(AW - 32) {1'b0}}, mem_stride[31:LOW_W]} +
      {{(AW - LOW_W - 1) {1'b0}}, 1'b1};
  assign next_row_mem = {
    row_mem_low[LOW_W] ? row_mem_high_carry : row_mem_high, row_mem_low[LOW_W-1:0]
  };
  assign next_row_spad = row_spad_reg + spad_stride_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      rows_left_reg <= 16'd0;
    end else if (take_cmd) begin
      active_reg <= (cmd_rows != 16'd0) && (cmd_row_bytes[ROW_W-1:5] != {BEAT_W{1'b0}});
      rows_left_reg <= cmd_rows;
    end else if (step && row_end) begin
      rows_left_reg <= rows_left_reg - 16'd1;
      if (rows_left_reg == 16'd1) begin
        active_reg <= 1'b0;
      end
    end
  end

  // address walk
  always @(posedge clk) begin
    if (take_cmd) begin
      row_beats_reg <= cmd_row_bytes[ROW_W-1:5];
      beats_left_reg <= cmd_row_bytes[ROW_W-1:5];
      spad_stride_reg <= cmd_spad_stride;
      row_mem_reg <= cmd_mem_addr;
      row_spad_reg <= cmd_spad_addr;
      mem_reg <= cmd_mem_addr;
      spad_reg <= cmd_spad_addr;
    end else if (step) begin
      if (row_end) begin
        beats_left_reg <= row_beats_reg;
        row_mem_reg <= next_row_mem;
        row_spad_reg <= next_row_spad;
        mem_reg <= next_row_mem;
        spad_reg <= next_row_spad;
      end else begin
        beats_left_reg <= beats_left_reg - {{(BEAT_W - 4) {1'b0}}, beats};
        mem_reg <= mem_reg + {{(AW - 9) {1'b0}}, beats, 5'd0};
        spad_reg <= spad_reg + {{(SAW - 9) {1'b0}}, beats, 5'd0};
      end
    end
  end

  // memory stride
  generate
    if (PACKED != 0) begin : g_packed
      assign mem_stride = {{(32 - ROW_W) {1'b0}}, row_beats_reg, 5'd0};
    end else begin : g_strided
      reg [31:0] mem_stride_reg;

      always @(posedge clk) begin
        if (take_cmd) begin
          mem_stride_reg <= cmd_mem_stride;
        end
      end

      assign mem_stride = mem_stride_reg;
    end
  endgenerate

  // burst register
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (step) begin
      out_valid_reg <= 1'b1;
    end else if (burst_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      out_mem_reg   <= mem_reg;
      out_spad_reg  <= spad_reg;
      out_beats_reg <= beats;
      out_last_reg  <= row_end && (rows_left_reg == 16'd1);
    end
  end

  assign burst_valid = out_valid_reg;
  assign burst_mem_addr = out_mem_reg;
  assign burst_spad_addr = out_spad_reg;
  assign burst_beats = out_beats_reg;
  assign burst_last = out_last_reg;
  assign busy = active_reg || out_valid_reg;

endmodule
