module smn_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       in_valid,
    input logic [3:0] in_data,
    input logic       out_ready,
    input logic       watch
);

  localparam WIDTH = 4;
  localparam DEPTH = 4;
  localparam CNT_W = $clog2(DEPTH + 1);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  smn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  wire              push = in_valid && in_ready;
  wire              pop = out_valid && out_ready;

  // entries held, and one watched entry with the number of entries ahead of it
  logic [CNT_W-1:0] held_reg;
  logic             armed_reg;
  logic [CNT_W-1:0] ahead_reg;
  logic [WIDTH-1:0] watched_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg  <= '0;
      armed_reg <= 1'b0;
    end else begin
      held_reg <= held_reg + CNT_W'(push) - CNT_W'(pop);
      if (armed_reg) begin
        if (pop) begin
          if (ahead_reg == '0) armed_reg <= 1'b0;
          else ahead_reg <= ahead_reg - 1'b1;
        end
      end else if (push && watch) begin
        armed_reg   <= 1'b1;
        ahead_reg   <= held_reg - CNT_W'(pop);
        watched_reg <= in_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_count : assert (count == held_reg);
      a_full : assert (in_ready == (held_reg != DEPTH[CNT_W-1:0]));
      a_order : assert (!(armed_reg && ahead_reg == '0) || (out_valid && out_data == watched_reg));
      a_kept : assert (!armed_reg || ahead_reg < held_reg);
    end
  end

endmodule
