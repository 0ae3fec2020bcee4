module smn_spad_bank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] op1,
    input logic       write_back,
    input logic       busy
);

  localparam logic [2:0] OP_IDLE = 3'd0;
  localparam logic [2:0] OP_MERGE = 3'd3;
  localparam logic [2:0] OP_FIX = 3'd5;

  // the write half of a read-modify-write owns the macro port
  a_write_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n) write_back |-> op1 == OP_IDLE);

  a_no_request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> op1 == OP_IDLE);

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) op1 == OP_MERGE);

  c_fix :
  cover property (@(posedge clk) disable iff (!rst_n) op1 == OP_FIX);

endmodule

bind smn_spad_bank smn_spad_bank_chk u_bank_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .op1       (op1),
    .write_back(write_back_reg),
    .busy      (busy)
);
