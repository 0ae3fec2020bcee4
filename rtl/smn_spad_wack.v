module smn_spad_wack #(
    parameter DEPTH = 8,
    parameter SEQ_W = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   accept,
    input  wire [            3:0] stages,
    input  wire [      SEQ_W-1:0] posted,
    input  wire [      SEQ_W-1:0] taken,
    output wire                   wack,
    output wire [$clog2(DEPTH):0] outstanding,
    output wire [$clog2(DEPTH):0] outstanding_next
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;

  reg  [  SEQ_W-1:0] entry_reg       [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] fill_reg;

  wire               push;
  wire               pop;
  wire [  SEQ_W-1:0] behind;
  wire [COUNT_W-1:0] staged;
  wire [COUNT_W-1:0] outstanding_now;

  // the read half of a read-modify-write posts its event four cycles
  // after the grant, when its write half reaches the macro
  assign push = stages[3];

  // an entry waits for every event posted up to its check stage, its own
  // included, to be taken
  assign behind = taken - entry_reg[rd_ptr_reg];
  assign pop = (fill_reg != {COUNT_W{1'b0}}) && !behind[SEQ_W-1];

  always @(posedge clk) begin
    if (push) begin
      entry_reg[wr_ptr_reg] <= posted;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      fill_reg   <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      fill_reg <= fill_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
    end
  end

  // granted writes not yet acknowledged
  assign staged = {{PTR_W{1'b0}}, stages[0]} + {{PTR_W{1'b0}}, stages[1]} +
      {{PTR_W{1'b0}}, stages[2]} + {{PTR_W{1'b0}}, stages[3]};
  assign outstanding_now = fill_reg + staged;

  // the pop itself is the acknowledgement, five cycles after the grant
  assign wack = pop;
  assign outstanding = outstanding_now;
  assign outstanding_next = outstanding_now + {{PTR_W{1'b0}}, accept} - {{PTR_W{1'b0}}, pop};

endmodule
