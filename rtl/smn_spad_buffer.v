module smn_spad_buffer #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             open_next,
    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_entry,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_entry,
    output wire [      1:0] count
);

  reg  [      1:0] count_reg;
  reg              ready_reg;
  reg  [WIDTH-1:0] head_reg;
  reg  [WIDTH-1:0] tail_reg;

  wire             push;
  wire [      1:0] count_next;

  assign push = push_valid && ready_reg;
  assign count_next = count_reg + {1'b0, push} - {1'b0, pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 2'd0;
      ready_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      ready_reg <= open_next && (count_next != 2'd2);
    end
  end

  // The head is loaded straight from the request when the buffer runs
  // empty, so a request can be granted in the cycle after its handshake.
  always @(posedge clk) begin
    if (pop || (count_reg == 2'd0)) begin
      head_reg <= (count_reg == 2'd2) ? tail_reg : push_entry;
    end
  end

  always @(posedge clk) begin
    if (push && (count_reg != {1'b0, pop})) begin
      tail_reg <= push_entry;
    end
  end

  assign push_ready = ready_reg;
  assign head_valid = count_reg != 2'd0;
  assign head_entry = head_reg;
  assign count = count_reg;

endmodule
