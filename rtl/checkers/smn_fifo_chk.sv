module smn_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 1);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // reference queue
  logic [WIDTH-1:0] model_reg[DEPTH];
  logic [CNT_W-1:0] model_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      model_count_reg <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop && slot + 1 < DEPTH) model_reg[slot] <= model_reg[slot+1];
      end
      if (push) model_reg[int'(model_count_reg)-int'(pop)] <= in_data;
      model_count_reg <= model_count_reg + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // nothing lost or duplicated, oldest first
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_reg);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_reg[0]);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) !in_ready);

endmodule

bind smn_fifo smn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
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
