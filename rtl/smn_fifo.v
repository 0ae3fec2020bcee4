module smn_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);

  reg  [WIDTH-1:0] mem        [0:DEPTH-1];
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [CNT_W-1:0] count_reg;

  wire             push;
  wire             pop;

  assign in_ready  = (count_reg != DEPTH[CNT_W-1:0]);
  assign out_valid = (count_reg != {CNT_W{1'b0}});
  assign out_data  = mem[rd_ptr_reg];
  assign count     = count_reg;

  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= in_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

endmodule
