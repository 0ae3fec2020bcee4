`include "smn_defs.vh"

module smn_scrubber (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    ev_room,
    output wire                    req_valid,
    output wire                    req_fix,
    output wire [            10:0] req_row,
    input  wire                    grant,
    input  wire                    check_done,
    input  wire                    check_single,
    input  wire                    check_double,
    input  wire                    fix_done,
    output wire                    ev_push,
    output wire [`SMN_SPAD_AW-1:0] ev_addr
);

  localparam [1:0] ST_CHECK = 2'd0;
  localparam [1:0] ST_CHECK_WAIT = 2'd1;
  localparam [1:0] ST_FIX = 2'd2;
  localparam [1:0] ST_FIX_WAIT = 2'd3;

  reg [ 1:0] state_reg;
  reg [ 1:0] state_next;
  reg [10:0] word_reg;
  reg        advance;

  always @(*) begin
    state_next = state_reg;
    advance = 1'b0;
    case (state_reg)
      ST_CHECK: begin
        if (grant) begin
          state_next = ST_CHECK_WAIT;
        end
      end
      ST_CHECK_WAIT: begin
        if (check_done) begin
          if (check_single) begin
            state_next = ST_FIX;
          end else begin
            state_next = ST_CHECK;
            advance = 1'b1;
          end
        end
      end
      ST_FIX: begin
        if (grant) begin
          state_next = ST_FIX_WAIT;
        end
      end
      default: begin
        if (fix_done) begin
          state_next = ST_CHECK;
          advance = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_CHECK;
      word_reg  <= 11'd0;
    end else begin
      state_reg <= state_next;
      if (advance) begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  // a check read only goes out with room for its event
  assign req_valid = enable && (((state_reg == ST_CHECK) && ev_room) || (state_reg == ST_FIX));
  assign req_fix = state_reg == ST_FIX;
  assign req_row = word_reg;

  assign ev_push = (state_reg == ST_CHECK_WAIT) && check_done && check_double;
  assign ev_addr = {
    1'b1, {(`SMN_SPAD_PARAM_BIT - `SMN_PARAM_WORD_MSB - 1) {1'b0}}, word_reg, 3'b000
  };

endmodule
