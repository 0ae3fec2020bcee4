`include "smn_defs.vh"

module smn_spad_bank #(
    parameter DEPTH  = 2048,
    parameter CHECKS = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 2:0] op1,
    input  wire [   $clog2(DEPTH)-1:0] row1,
    input  wire [`SMN_SPAD_WORD_W-1:0] wdata1,
    input  wire [                 7:0] wstrb1,
    output wire                        busy_next,
    output wire [                 2:0] rd_op,
    output wire [   $clog2(DEPTH)-1:0] rd_row,
    output wire [   $clog2(DEPTH)-1:0] late_row,
    output wire [`SMN_SPAD_WORD_W-1:0] rd_data,
    output wire                        rd_single,
    output wire                        rd_double,
    output wire                        corr
);

  localparam ROW_W = $clog2(DEPTH);
  localparam WORD_W = `SMN_SPAD_WORD_W;
  localparam CODE_W = `SMN_SPAD_CODE_W;

  localparam [2:0] OP_IDLE = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_WRITE = 3'd2;
  localparam [2:0] OP_MERGE = 3'd3;
  localparam [2:0] OP_CHECK = 3'd4;
  localparam [2:0] OP_FIX = 3'd5;

  // only a bank that serves the scrubber keeps the top bit of its operations
  localparam OP_W = CHECKS ? 3 : 2;

  reg  [  OP_W-1:0] op2_reg;
  reg  [ ROW_W-1:0] row2_reg;
  reg  [WORD_W-1:0] wdata2_reg;
  reg  [       7:0] wstrb2_reg;
  reg  [  OP_W-1:0] op3_reg;
  reg  [ ROW_W-1:0] row3_reg;
  reg  [WORD_W-1:0] wdata3_reg;
  reg  [       7:0] wstrb3_reg;
  reg  [CODE_W-1:0] code3_reg;
  reg               write_back_reg;
  reg  [ ROW_W-1:0] row4_reg;
  reg  [WORD_W-1:0] merged4_reg;

  wire [       2:0] op2;
  wire [       2:0] op3;
  wire              locks1;
  wire              locks2;
  wire              locks3;
  wire              reads2;
  wire              busy;
  wire [CODE_W-1:0] ram_rdata;
  wire [WORD_W-1:0] corrected;
  wire              err_single;
  wire              err_double;
  wire [WORD_W-1:0] merged;
  wire              write_back;
  wire              ram_ce;
  wire              ram_we;
  wire [ ROW_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_wword;
  wire [CODE_W-1:0] ram_wcode;

  // macro and check stages behind the request register
  always @(posedge clk) begin
    if (!rst_n) begin
      op2_reg <= OP_IDLE[OP_W-1:0];
      op3_reg <= OP_IDLE[OP_W-1:0];
    end else begin
      op2_reg <= op1[OP_W-1:0];
      op3_reg <= op2_reg;
    end
  end

  generate
    if (CHECKS) begin : g_checks
      assign op2 = op2_reg;
      assign op3 = op3_reg;
    end else begin : g_no_checks
      assign op2 = {1'b0, op2_reg};
      assign op3 = {1'b0, op3_reg};
    end
  endgenerate

  always @(posedge clk) begin
    row2_reg   <= row1;
    wdata2_reg <= wdata1;
    wstrb2_reg <= wstrb1;
    row3_reg   <= row2_reg;
    wdata3_reg <= wdata2_reg;
    wstrb3_reg <= wstrb2_reg;
  end

  assign reads2 = (op2 == OP_READ) || (op2 == OP_MERGE) || (op2 == OP_CHECK) || (op2 == OP_FIX);

  always @(posedge clk) begin
    if (reads2) begin
      code3_reg <= ram_rdata;
    end
  end

  // read-modify-write holds the bank until its write in stage four
  assign locks1 = (op1 == OP_MERGE) || (op1 == OP_FIX);
  assign locks2 = (op2 == OP_MERGE) || (op2 == OP_FIX);
  assign locks3 = (op3 == OP_MERGE) || (op3 == OP_FIX);
  assign busy = locks1 || locks2 || locks3;

  // what the stages behind the request register still hold in the next cycle
  assign busy_next = locks1 || locks2;

  smn_secded_dec u_dec (
      .code      (code3_reg),
      .data      (corrected),
      .err_single(err_single),
      .err_double(err_double)
  );

  // a double-bit error leaves zeros in the bytes the write does not cover
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_merge
      assign merged[byte_index*8+:8] = wstrb3_reg[byte_index] ? wdata3_reg[byte_index*8+:8] :
          (err_double ? 8'd0 : corrected[byte_index*8+:8]);
    end
  endgenerate

  assign write_back = (op3 == OP_MERGE) || ((op3 == OP_FIX) && err_single);

  // the merged word is registered before it is encoded, because decode,
  // merge and encode together do not fit one cycle in front of the macro
  always @(posedge clk) begin
    if (!rst_n) begin
      write_back_reg <= 1'b0;
    end else begin
      write_back_reg <= write_back;
    end
  end

  always @(posedge clk) begin
    row4_reg    <= row3_reg;
    merged4_reg <= merged;
  end

  // macro port
  assign ram_ce = write_back_reg || (op1 != OP_IDLE);
  assign ram_we = write_back_reg || (op1 == OP_WRITE);
  assign ram_addr = write_back_reg ? row4_reg : row1;
  assign ram_wword = write_back_reg ? merged4_reg : wdata1;

  smn_secded_enc u_enc (
      .data(ram_wword),
      .code(ram_wcode)
  );

  smn_ram_sp #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wcode),
      .rdata(ram_rdata)
  );

  assign rd_op = op3;
  assign rd_row = row3_reg;
  assign late_row = row4_reg;
  assign rd_data = corrected;
  assign rd_single = err_single && (op3 != OP_IDLE) && (op3 != OP_WRITE);
  assign rd_double = err_double && (op3 != OP_IDLE) && (op3 != OP_WRITE);
  assign corr = err_single && ((op3 == OP_READ) || (op3 == OP_MERGE) || (op3 == OP_FIX));

endmodule
