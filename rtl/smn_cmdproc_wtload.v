`include "smn_defs.vh"

module smn_cmdproc_wtload #(
    parameter NUM_PE = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         push,
    output wire                         room,
    input  wire [      `SMN_AXI_AW-1:0] push_addr,
    input  wire [    `SMN_WT_TAG_W-1:0] push_tag,
    input  wire [     `SMN_CHUNK_W-1:0] push_blocks,
    input  wire [`SMN_SUB_BLOCKS_W-1:0] push_sub_blocks,
    input  wire [   `SMN_K_LINES_W-1:0] push_k_lines,
    input  wire [ `SMN_SUB_LINES_W-1:0] push_sub_lines,
    input  wire [                  1:0] half_empty,
    output wire                         wt_valid,
    input  wire                         wt_ready,
    output wire [      `SMN_AXI_AW-1:0] wt_mem_addr,
    output wire [     `SMN_SPAD_AW-1:0] wt_spad_addr,
    output wire [   `SMN_PAYLOAD_W-1:0] wt_payload_bytes,
    output wire [`SMN_SUB_BLOCKS_W-1:0] wt_blocks,
    output wire [    `SMN_WT_TAG_W-1:0] wt_tag,
    output wire [                 15:0] wt_first_block,
    output wire                         half_load,
    output wire                         half_load_half,
    output wire [`SMN_SUB_BLOCKS_W-1:0] half_load_blocks,
    output wire                         half_load_first,
    output wire                         idle
);

  localparam AW = `SMN_AXI_AW;
  localparam SAW = `SMN_SPAD_AW;
  localparam PAY_W = `SMN_PAYLOAD_W;
  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam SUB_W = `SMN_SUB_BLOCKS_W;
  localparam K_W = `SMN_K_LINES_W;
  localparam LINES_W = `SMN_SUB_LINES_W;
  localparam REC_W = AW + `SMN_WT_TAG_W + `SMN_CHUNK_W + SUB_W + K_W + LINES_W;
  localparam [SAW-1:0] HALF1_BASE = 21'h20000;

  // a block holds K x NUM_PE weights of four bits and a bias of four bytes
  // for each of its NUM_PE columns
  localparam PE_SHIFT = $clog2(NUM_PE);
  localparam integer BIAS_BYTES_INT = 4 * NUM_PE;
  localparam [PAY_W-1:0] BIAS_BYTES = BIAS_BYTES_INT[PAY_W-1:0];

  // queued gemm records
  reg [REC_W-1:0] queue_reg[0:DEPTH-1];
  reg [PTR_W-1:0] queue_head_reg;
  reg [PTR_W-1:0] queue_tail_reg;
  reg [PTR_W:0] queue_count_reg;

  // sub-stage walk of the active record
  reg active_reg;
  reg [AW-1:0] addr_reg;
  reg [`SMN_WT_TAG_W-1:0] tag_reg;
  reg [`SMN_CHUNK_W-1:0] first_reg;
  reg [`SMN_CHUNK_W-1:0] left_reg;
  reg [SUB_W-1:0] sub_reg;
  reg [K_W-1:0] k_lines_reg;
  reg [LINES_W-1:0] step_lines_reg;
  reg [SUB_W-1:0] this_reg;
  reg half_reg;

  wire [REC_W-1:0] head_rec = queue_reg[queue_head_reg];
  wire pop = !active_reg && (queue_count_reg != {(PTR_W + 1) {1'b0}});
  wire fire = wt_valid && wt_ready;
  wire [`SMN_CHUNK_W-1:0] left_next = left_reg - {2'd0, this_reg};

  wire [AW-1:0] head_addr;
  wire [`SMN_WT_TAG_W-1:0] head_tag;
  wire [`SMN_CHUNK_W-1:0] head_blocks;
  wire [SUB_W-1:0] head_sub;
  wire [K_W-1:0] head_k_lines;
  wire [LINES_W-1:0] head_step_lines;

  assign {head_addr, head_tag, head_blocks, head_sub, head_k_lines, head_step_lines} = head_rec;

  always @(posedge clk) begin
    if (push) begin
      queue_reg[queue_tail_reg] <= {
        push_addr, push_tag, push_blocks, push_sub_blocks, push_k_lines, push_sub_lines
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_head_reg  <= {PTR_W{1'b0}};
      queue_tail_reg  <= {PTR_W{1'b0}};
      queue_count_reg <= {(PTR_W + 1) {1'b0}};
      active_reg      <= 1'b0;
      half_reg        <= 1'b0;
    end else begin
      if (push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      if (pop) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};

      if (pop) begin
        active_reg     <= 1'b1;
        addr_reg       <= head_addr;
        tag_reg        <= head_tag;
        first_reg      <= 10'd0;
        left_reg       <= head_blocks;
        sub_reg        <= head_sub;
        k_lines_reg    <= head_k_lines;
        step_lines_reg <= head_step_lines;
        this_reg       <= ({2'd0, head_sub} < head_blocks) ? head_sub : head_blocks[7:0];
      end else if (fire) begin
        half_reg  <= !half_reg;
        addr_reg  <= addr_reg + {{(AW - LINES_W - 5) {1'b0}}, step_lines_reg, 5'd0};
        first_reg <= first_reg + {2'd0, this_reg};
        left_reg  <= left_next;
        this_reg  <= ({2'd0, sub_reg} < left_next) ? sub_reg : left_next[7:0];
        if (left_next == 10'd0) begin
          active_reg <= 1'b0;
        end
      end
    end
  end

  assign room             = queue_count_reg != DEPTH[PTR_W:0];
  assign wt_valid         = active_reg && half_empty[half_reg];
  assign wt_mem_addr      = addr_reg;
  assign wt_spad_addr     = half_reg ? HALF1_BASE : {SAW{1'b0}};
  assign wt_payload_bytes = ({{(PAY_W - K_W) {1'b0}}, k_lines_reg} << (PE_SHIFT + 4)) + BIAS_BYTES;
  assign wt_blocks        = this_reg;
  assign wt_tag           = tag_reg;
  assign wt_first_block   = {6'd0, first_reg};
  assign half_load        = fire;
  assign half_load_half   = half_reg;
  assign half_load_blocks = this_reg;
  assign half_load_first  = first_reg == 10'd0;
  assign idle             = !active_reg && (queue_count_reg == {(PTR_W + 1) {1'b0}});

endmodule
