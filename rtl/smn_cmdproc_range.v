`include "smn_defs.vh"

module smn_cmdproc_range #(
    parameter SPAD_DEPTH = 2048
) (
    input  wire                        clk,
    input  wire                        run,
    output wire                        fields,
    output wire                        done,
    input  wire [     `SMN_KIND_W-1:0] kind,
    input  wire                        field_bad,
    input  wire                        field_nofit,
    input  wire                        gelu,
    input  wire                        residual,
    input  wire [   `SMN_HIDDEN_W-1:0] hidden,
    input  wire [                95:0] op_a,
    input  wire [                95:0] op_b,
    input  wire [`SMN_ROW_BYTES_W-1:0] a_bytes,
    input  wire [`SMN_ROW_BYTES_W-1:0] b_bytes,
    input  wire [`SMN_ROW_BYTES_W-1:0] c_bytes,
    input  wire [                10:0] row_lines,
    input  wire [                34:0] mem_first,
    input  wire [    `SMN_SPAD_AW-1:0] a_addr,
    input  wire [    `SMN_SPAD_AW-1:0] b_addr,
    input  wire [    `SMN_SPAD_AW-1:0] c_addr,
    input  wire [                13:5] param_addr,
    input  wire [   `SMN_PARAM_AW-1:0] gamma,
    input  wire [   `SMN_PARAM_AW-1:0] beta,
    input  wire                        same_pitch,
    output wire                        bad,
    output wire                        nofit,
    output wire [`SMN_SUB_LINES_W-1:0] sub_lines,
    output wire [`SMN_SPAD_LINE_W-1:0] rd0_lo,
    output wire [`SMN_SPAD_LINE_W-1:0] rd0_hi,
    output wire [`SMN_SPAD_LINE_W-1:0] rd1_lo,
    output wire [`SMN_SPAD_LINE_W-1:0] rd1_hi,
    output wire [`SMN_SPAD_LINE_W-1:0] wr_lo,
    output wire [`SMN_SPAD_LINE_W-1:0] wr_hi,
    output wire [ `SMN_MEM_LINE_W-1:0] mem_hi
);

  localparam END_W = 38;

  localparam [`SMN_KIND_W-1:0] KIND_LOAD = 4'd0;
  localparam [`SMN_KIND_W-1:0] KIND_STORE = 4'd1;
  localparam [`SMN_KIND_W-1:0] KIND_PARAM = 4'd2;
  localparam [`SMN_KIND_W-1:0] KIND_GEMM = 4'd3;
  localparam [`SMN_KIND_W-1:0] KIND_QK = 4'd6;
  localparam [`SMN_KIND_W-1:0] KIND_AV = 4'd7;
  localparam [`SMN_KIND_W-1:0] KIND_SOFTMAX = 4'd8;
  localparam [`SMN_KIND_W-1:0] KIND_LAYERNORM = 4'd9;

  // phases after the field cycle
  localparam [3:0] PH_FIELDS = 4'd0;
  localparam [3:0] PH_MUL_LAST = 4'd6;
  localparam [3:0] PH_CAPTURE = 4'd4;
  localparam [3:0] PH_CAPTURE_LAST = 4'd9;
  localparam [3:0] PH_SUM_A = 4'd10;
  localparam [3:0] PH_SUM_B = 4'd11;
  localparam [3:0] PH_COMPARE = 4'd12;
  localparam [3:0] PH_DONE = 4'd13;

  // limits in bytes and 32-byte lines
  localparam [END_W-1:0] ACT_LO = 38'h4_0000;
  localparam [END_W-1:0] ACT_HI = 38'h10_0000;
  localparam [15:0] PARAM_LINE = 16'h8000;
  localparam [15:0] GELU_LINES = 16'd8;
  localparam [15:0] EXP_LINE = 16'd8;
  localparam [15:0] EXP_LINES = 16'd8;
  localparam [9:0] PARAM_LINES = 10'd512;
  localparam [14:0] PARAM_BYTES = 15'd16384;
  localparam [35:0] MEM_LINES = 36'h8_0000_0000;
  localparam integer HALF_LINES_INT = 2 * SPAD_DEPTH;
  localparam [35:0] HALF_LINES = {4'd0, HALF_LINES_INT[31:0]};
  localparam [15:0] DEPTH_ROWS = SPAD_DEPTH[15:0];
  localparam SMALL_BUILD = SPAD_DEPTH < `SMN_SPAD_MAX_DEPTH;

  reg [3:0] phase_reg;

  always @(posedge clk) begin
    if (!run) begin
      phase_reg <= PH_FIELDS;
    end else if (phase_reg != PH_DONE) begin
      phase_reg <= phase_reg + 4'd1;
    end
  end

  // products, one 16x16 multiplier shared by the phases and split into two
  // 16x8 halves to keep it inside a cycle
  reg  [ 15:0] mul_a_reg;
  reg  [ 15:0] mul_b_reg;
  reg  [ 23:0] mul_low_reg;
  reg  [ 23:0] mul_high_reg;
  reg  [ 31:0] mul_p_reg;
  reg  [ 31:0] prod_reg                                                           [0:3];
  // the span reads this product 16 bits up in 44 bits, so its top four bits
  // never count
  reg  [ 27:0] span_prod_reg;
  reg  [ 31:0] weight_prod_reg;
  wire         mul_phase = (phase_reg != PH_FIELDS) && (phase_reg <= PH_MUL_LAST);
  wire [  2:0] mul_slot = phase_reg[2:0] - 3'd1;
  wire [  2:0] prod_index = phase_reg[2:0] - PH_CAPTURE[2:0];

  // six operand pairs padded to eight, so no slot reads past the end
  wire [127:0] op_a_slots = {32'd0, op_a};
  wire [127:0] op_b_slots = {32'd0, op_b};

  always @(posedge clk) begin
    mul_a_reg <= mul_phase ? op_a_slots[16*mul_slot+:16] : 16'd0;
    mul_b_reg <= mul_phase ? op_b_slots[16*mul_slot+:16] : 16'd0;
    mul_low_reg <= mul_a_reg * mul_b_reg[7:0];
    mul_high_reg <= mul_a_reg * mul_b_reg[15:8];
    mul_p_reg <= {8'd0, mul_low_reg} + {mul_high_reg, 8'd0};
    if (phase_reg >= PH_CAPTURE && phase_reg <= PH_CAPTURE_LAST) begin
      case (prod_index)
        3'd4: span_prod_reg <= mul_p_reg[27:0];
        3'd5: weight_prod_reg <= mul_p_reg;
        default: prod_reg[prod_index[1:0]] <= mul_p_reg;
      endcase
    end
  end

  // tensor ends in bytes
  reg [           END_W-1:0] a_end_reg;
  reg [           END_W-1:0] b_end_reg;
  reg [           END_W-1:0] c_end_reg;
  reg [                35:0] row_end_reg;
  reg [                43:0] span_reg;
  reg [                23:0] mem_low_reg;
  reg [                11:0] param_end_reg;
  reg [                44:0] mem_end_reg;
  reg [                35:0] wt_end_reg;
  reg [                19:6] a_last_reg;
  reg [                19:6] b_last_reg;
  reg [                19:6] c_last_reg;
  reg [`SMN_SPAD_LINE_W-1:0] a_hi_reg;
  reg [`SMN_SPAD_LINE_W-1:0] b_hi_reg;
  reg [`SMN_SPAD_LINE_W-1:0] c_hi_reg;

  function automatic [END_W-1:0] tensor_end;
    input [20:0] addr;
    input [31:0] lines;
    input [15:0] bytes;
    begin
      tensor_end = {17'd0, addr} + {1'b0, lines, 5'd0} + {22'd0, bytes};
    end
  endfunction

  // row and group of the last byte
  function automatic [19:6] last_row;
    input [19:0] range_end;
    begin
      last_row = range_end[19:6] - {13'd0, range_end[5:0] == 6'd0};
    end
  endfunction

  // These sums load in every cycle and are read only after their operands
  // settle, so synthesis has no phase enable to share one adder through a mux.
  // The memory end takes the low half first, because one three-term add was
  // the unit's worst path between registers.
  always @(posedge clk) begin
    row_end_reg <= {1'd0, mem_first} + {25'd0, row_lines};
    span_reg <= {12'd0, prod_reg[3]} + ({16'd0, span_prod_reg} << 16);
    mem_low_reg <= {1'd0, row_end_reg[22:0]} + {1'd0, span_reg[22:0]};
    mem_end_reg <= {
      {9'd0, row_end_reg[35:23]} + {1'd0, span_reg[43:23]} + {21'd0, mem_low_reg[23]},
      mem_low_reg[22:0]
    };
    wt_end_reg <= {1'd0, mem_first} + {4'd0, weight_prod_reg};
  end

  always @(posedge clk) begin
    if (phase_reg == PH_SUM_A) begin
      a_end_reg     <= tensor_end(a_addr, prod_reg[0], a_bytes);
      b_end_reg     <= tensor_end(b_addr, prod_reg[1], b_bytes);
      c_end_reg     <= tensor_end(c_addr, prod_reg[2], c_bytes);
      param_end_reg <= {3'd0, param_addr} + {1'd0, row_lines};
    end
    if (phase_reg == PH_SUM_B) begin
      a_last_reg <= last_row(a_end_reg[19:0]);
      b_last_reg <= last_row(b_end_reg[19:0]);
      c_last_reg <= last_row(c_end_reg[19:0]);
      a_hi_reg   <= a_end_reg[20:5] + {15'd0, a_end_reg[4:0] != 5'd0};
      b_hi_reg   <= b_end_reg[20:5] + {15'd0, b_end_reg[4:0] != 5'd0};
      c_hi_reg   <= c_end_reg[20:5] + {15'd0, c_end_reg[4:0] != 5'd0};
    end
  end

  // a range of a small build must stay inside the rows of one group
  function automatic fits_build;
    input [13:0] first;
    input [13:0] last;
    begin
      if (SMALL_BUILD) begin
        fits_build = ({5'd0, first[10:0]} < DEPTH_ROWS) && ({5'd0, last[10:0]} < DEPTH_ROWS)
                   && (first[13:11] == last[13:11]);
      end else begin
        fits_build = 1'b1;
      end
    end
  endfunction

  function automatic in_act;
    input [20:0] lo;
    input [END_W-1:0] hi;
    begin
      in_act = ({17'd0, lo} >= ACT_LO) && (hi <= ACT_HI);
    end
  endfunction

  function automatic overlap;
    input [20:0] a_lo;
    input [END_W-1:0] a_hi;
    input [20:0] b_lo;
    input [END_W-1:0] b_hi;
    begin
      overlap = ({17'd0, a_lo} < b_hi) && ({17'd0, b_lo} < a_hi);
    end
  endfunction

  wire a_ok = in_act(a_addr, a_end_reg);
  wire b_ok = in_act(b_addr, b_end_reg);
  wire c_ok = in_act(c_addr, c_end_reg);
  wire a_fits = fits_build(a_addr[19:6], a_last_reg);
  wire b_fits = fits_build(b_addr[19:6], b_last_reg);
  wire c_fits = fits_build(c_addr[19:6], c_last_reg);
  wire ac_overlap = overlap(a_addr, a_end_reg, c_addr, c_end_reg);
  wire bc_overlap = overlap(b_addr, b_end_reg, c_addr, c_end_reg);
  wire in_place = (a_addr == c_addr) && same_pitch;
  wire head_bad = prod_reg[3] != {21'd0, hidden};
  wire mem_bad = mem_end_reg > {9'd0, MEM_LINES};

  // gamma and beta of a layer norm
  wire [14:0] gamma_end = {1'b0, gamma} + {4'd0, hidden};
  wire [14:0] beta_end = {1'b0, beta} + {4'd0, hidden};
  wire [13:5] vector_lo = (gamma < beta) ? gamma[13:5] : beta[13:5];
  wire [14:5] vector_hi = (gamma_end < beta_end) ? beta_end[14:5] : gamma_end[14:5];

  reg bad_range;
  reg nofit_range;
  always @(*) begin
    bad_range   = 1'b0;
    nofit_range = 1'b0;
    case (kind)
      KIND_LOAD, KIND_STORE: begin
        bad_range   = !a_ok || mem_bad;
        nofit_range = !a_fits;
      end
      KIND_PARAM: begin
        bad_range = (param_end_reg > {2'd0, PARAM_LINES}) || mem_bad;
      end
      KIND_GEMM: begin
        bad_range   = !a_ok || !c_ok || ac_overlap || (residual && (!b_ok || bc_overlap))
                    || (wt_end_reg > MEM_LINES);
        nofit_range = ({4'd0, prod_reg[3]} > HALF_LINES) || !a_fits || !c_fits
                    || (residual && !b_fits);
      end
      KIND_QK, KIND_AV: begin
        bad_range   = !a_ok || !b_ok || !c_ok || ac_overlap || bc_overlap || head_bad;
        nofit_range = !a_fits || !b_fits || !c_fits;
      end
      KIND_SOFTMAX: begin
        bad_range   = !a_ok || !c_ok || (ac_overlap && !in_place);
        nofit_range = !a_fits || !c_fits;
      end
      KIND_LAYERNORM: begin
        bad_range   = !a_ok || !c_ok || (ac_overlap && !in_place) || (gamma_end > PARAM_BYTES)
                    || (beta_end > PARAM_BYTES);
        nofit_range = !a_fits || !c_fits;
      end
      default: begin
      end
    endcase
  end

  // verdict and scoreboard ranges, the decode picks those that apply
  reg verdict_bad_reg;
  reg verdict_nofit_reg;
  reg [`SMN_SPAD_LINE_W-1:0] rd0_lo_reg;
  reg [`SMN_SPAD_LINE_W-1:0] rd0_hi_reg;
  reg [`SMN_SPAD_LINE_W-1:0] rd1_lo_reg;
  reg [`SMN_SPAD_LINE_W-1:0] rd1_hi_reg;
  reg [`SMN_SPAD_LINE_W-1:0] wr_lo_reg;
  reg [`SMN_SPAD_LINE_W-1:0] wr_hi_reg;
  reg [`SMN_MEM_LINE_W-1:0] mem_hi_reg;

  always @(posedge clk) begin
    if (phase_reg == PH_COMPARE) begin
      verdict_bad_reg   <= field_bad || bad_range;
      verdict_nofit_reg <= field_nofit || nofit_range;
      rd0_lo_reg        <= a_addr[20:5];
      rd0_hi_reg        <= a_hi_reg;
      rd1_lo_reg        <= b_addr[20:5];
      rd1_hi_reg        <= b_hi_reg;
      wr_lo_reg         <= c_addr[20:5];
      wr_hi_reg         <= c_hi_reg;
      mem_hi_reg        <= mem_end_reg[35:0];
      case (kind)
        KIND_LOAD: begin
          wr_lo_reg <= a_addr[20:5];
          wr_hi_reg <= a_hi_reg;
        end
        KIND_PARAM: begin
          wr_lo_reg <= PARAM_LINE + {7'd0, param_addr};
          wr_hi_reg <= PARAM_LINE + {4'd0, param_end_reg};
        end
        KIND_GEMM: begin
          if (gelu) begin
            rd1_lo_reg <= PARAM_LINE;
            rd1_hi_reg <= PARAM_LINE + GELU_LINES;
          end
        end
        KIND_SOFTMAX: begin
          rd1_lo_reg <= PARAM_LINE + EXP_LINE;
          rd1_hi_reg <= PARAM_LINE + EXP_LINE + EXP_LINES;
        end
        KIND_LAYERNORM: begin
          rd1_lo_reg <= PARAM_LINE + {7'd0, vector_lo};
          rd1_hi_reg <= PARAM_LINE + {6'd0, vector_hi};
        end
        default: begin
        end
      endcase
    end
  end

  assign fields    = run && (phase_reg == PH_FIELDS);
  assign done      = run && (phase_reg == PH_DONE);
  assign bad       = verdict_bad_reg;
  assign nofit     = verdict_nofit_reg;
  assign sub_lines = span_prod_reg[`SMN_SUB_LINES_W-1:0];
  assign rd0_lo    = rd0_lo_reg;
  assign rd0_hi    = rd0_hi_reg;
  assign rd1_lo    = rd1_lo_reg;
  assign rd1_hi    = rd1_hi_reg;
  assign wr_lo     = wr_lo_reg;
  assign wr_hi     = wr_hi_reg;
  assign mem_hi    = mem_hi_reg;

endmodule
