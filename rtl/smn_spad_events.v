`include "smn_defs.vh"

module smn_spad_events #(
    parameter NUM_SRC = 8,
    parameter DEPTH = 8,
    parameter SEQ_W = 8,
    parameter [NUM_SRC*`SMN_UNIT_W-1:0] SRC_UNIT = {NUM_SRC{`SMN_UNIT_SPAD}},
    parameter [NUM_SRC*`SMN_CODE_W-1:0] SRC_CODE = {NUM_SRC{`SMN_EV_ECC_DOUBLE}},
    parameter [NUM_SRC*4-1:0] SRC_SLOTS = {NUM_SRC{4'd8}},
    parameter [NUM_SRC-1:0] SRC_PARAM = {NUM_SRC{1'b0}}
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                  NUM_SRC-1:0] push,
    // the byte bits of an address, the fixed bits of a source that reports
    // the parameter store and the slots above a source's own are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     NUM_SRC*`SMN_SPAD_AW-1:0] push_addr,
    input  wire [  NUM_SRC*`SMN_SPAD_LANES-1:0] push_mask,
    input  wire [                  NUM_SRC-1:0] push_carry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [NUM_SRC*($clog2(DEPTH)+1)-1:0] count,
    output wire [NUM_SRC*($clog2(DEPTH)+1)-1:0] count_next,
    output wire [                    SEQ_W-1:0] posted,
    output wire [                    SEQ_W-1:0] taken,
    output wire                                 ev_valid,
    input  wire                                 ev_ready,
    output wire [              `SMN_CODE_W-1:0] ev_code,
    output wire [              `SMN_UNIT_W-1:0] ev_unit,
    output wire [              `SMN_AXI_AW-1:0] ev_addr
);

  localparam SAW = `SMN_SPAD_AW;
  localparam LANES = `SMN_SPAD_LANES;
  localparam SLOT_W = $clog2(LANES);
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam SRC_W = $clog2(NUM_SRC);
  localparam CODE_W = `SMN_CODE_W;
  localparam [CODE_W-1:0] CODE_NONE = `SMN_EV_NONE;

  // code bits that some source sets apart from their value after reset
  function [CODE_W-1:0] code_changes;
    input integer sources;
    integer index;
    begin
      code_changes = {CODE_W{1'b0}};
      for (index = 0; index < sources; index = index + 1) begin
        code_changes = code_changes | (SRC_CODE[index*CODE_W+:CODE_W] ^ CODE_NONE);
      end
    end
  endfunction

  localparam [CODE_W-1:0] CODE_CHANGES = code_changes(NUM_SRC);

  wire    [      NUM_SRC-1:0] nonempty;
  wire    [  NUM_SRC*SAW-1:0] head_addr;
  wire    [      NUM_SRC-1:0] head_last;
  wire    [NUM_SRC*SEQ_W-1:0] head_seq;
  reg     [NUM_SRC*SEQ_W-1:0] push_seq;
  reg     [      NUM_SRC-1:0] present;
  reg     [        SRC_W-1:0] select;
  reg                         select_found;

  reg     [        SEQ_W-1:0] posted_reg;
  reg     [        SEQ_W-1:0] next_reg;
  reg     [        SEQ_W-1:0] taken_reg;
  reg                         ev_valid_reg;
  reg                         ev_last_reg;
  reg     [  `SMN_UNIT_W-1:0] ev_unit_reg;
  reg     [          SAW-1:3] ev_addr_reg;

  // entries are numbered as they are posted, lower sources first in a cycle;
  // the pushes of the lower sources are counted apart and added once, which
  // keeps the late push bits off a chain of wide adders
  integer                     source_index;
  reg     [          SRC_W:0] ahead;
  always @(*) begin
    ahead = {(SRC_W + 1) {1'b0}};
    for (source_index = 0; source_index < NUM_SRC; source_index = source_index + 1) begin
      push_seq[source_index*SEQ_W+:SEQ_W] = posted_reg + {{(SEQ_W - SRC_W - 1) {1'b0}}, ahead};
      ahead = ahead + {{SRC_W{1'b0}}, push[source_index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      posted_reg <= {SEQ_W{1'b0}};
    end else begin
      posted_reg <= posted_reg + {{(SEQ_W - SRC_W - 1) {1'b0}}, ahead};
    end
  end

  // one queue per source
  genvar source;
  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_queue
      localparam SLOTS = SRC_SLOTS[source*4+:4];

      reg  [  SEQ_W-1:0] seq_reg     [0:DEPTH-1];
      reg  [  PTR_W-1:0] wr_ptr_reg;
      reg  [  PTR_W-1:0] rd_ptr_reg;
      reg  [COUNT_W-1:0] count_reg;
      wire [  LANES-1:0] shown;
      wire [    SAW-1:0] base_addr;
      wire               base_carry;
      wire [  LANES-1:0] head_mask;
      wire [  LANES-1:0] remaining;
      wire [  LANES-1:0] lowest;
      wire               pop;
      wire [COUNT_W-1:0] count_after;
      reg  [ SLOT_W-1:0] slot;

      // words of the head entry not yet presented, lowest address first
      assign remaining = head_mask & ~shown;
      assign lowest = remaining & (~remaining + {{(LANES - 1) {1'b0}}, 1'b1});

      integer lane;
      always @(*) begin
        slot = {SLOT_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          slot = slot | (lowest[lane] ? lane[SLOT_W-1:0] : {SLOT_W{1'b0}});
        end
      end

      // the entry leaves its queue with its last word
      assign pop = present[source] && head_last[source];
      assign count_after = (push[source] && !pop) ? count_reg + 1'b1 :
          (!push[source] && pop) ? count_reg - 1'b1 : count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
        end else begin
          if (push[source]) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          count_reg <= count_after;
        end
      end

      // The last slot of a source is always the last word of its entry, and
      // the entry leaves as it is shown, so that slot is never marked. A
      // source of one slot marks none.
      if (SLOTS > 1) begin : g_shown
        reg [SLOTS-2:0] shown_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            shown_reg <= {(SLOTS - 1) {1'b0}};
          end else if (pop) begin
            shown_reg <= {(SLOTS - 1) {1'b0}};
          end else if (present[source]) begin
            shown_reg <= shown_reg | lowest[SLOTS-2:0];
          end
        end

        assign shown = {{(LANES - SLOTS + 1) {1'b0}}, shown_reg};
      end else begin : g_single
        assign shown = {LANES{1'b0}};
      end

      always @(posedge clk) begin
        if (push[source]) begin
          seq_reg[wr_ptr_reg] <= push_seq[source*SEQ_W+:SEQ_W];
        end
      end

      // entries keep only the address bits and slots that can change
      if (SRC_PARAM[source]) begin : g_param
        reg [`SMN_PARAM_WORD_MSB-3:0] word_reg[0:DEPTH-1];

        always @(posedge clk) begin
          if (push[source]) begin
            word_reg[wr_ptr_reg] <= push_addr[source*SAW+3+:`SMN_PARAM_WORD_MSB-2];
          end
        end

        assign base_addr = {
          1'b1,
          {(`SMN_SPAD_PARAM_BIT - `SMN_PARAM_WORD_MSB - 1) {1'b0}},
          word_reg[rd_ptr_reg],
          3'b000
        };
        assign base_carry = 1'b0;
      end else begin : g_spad
        reg [SAW-4:0] entry_reg[0:DEPTH-1];
        reg           carry_reg[0:DEPTH-1];

        always @(posedge clk) begin
          if (push[source]) begin
            entry_reg[wr_ptr_reg] <= push_addr[source*SAW+3+:SAW-3];
            carry_reg[wr_ptr_reg] <= push_carry[source];
          end
        end

        assign base_addr  = {entry_reg[rd_ptr_reg], 3'b000};
        assign base_carry = carry_reg[rd_ptr_reg];
      end

      // an entry is pushed only with a word to report, so a source of one
      // slot needs no mask
      if (SLOTS == 1) begin : g_single_mask
        assign head_mask = {{(LANES - 1) {1'b0}}, 1'b1};
      end else if (SLOTS < LANES) begin : g_narrow
        reg [SLOTS-1:0] mask_reg[0:DEPTH-1];

        always @(posedge clk) begin
          if (push[source]) begin
            mask_reg[wr_ptr_reg] <= push_mask[source*LANES+:SLOTS];
          end
        end

        assign head_mask = {{(LANES - SLOTS) {1'b0}}, mask_reg[rd_ptr_reg]};
      end else begin : g_wide
        reg [LANES-1:0] mask_reg[0:DEPTH-1];

        always @(posedge clk) begin
          if (push[source]) begin
            mask_reg[wr_ptr_reg] <= push_mask[source*LANES+:LANES];
          end
        end

        assign head_mask = mask_reg[rd_ptr_reg];
      end

      // a word lies 8 bytes per lane past the request address, so a window
      // that wraps goes on in the next row, or in row 0 of the next group
      // when the port carried the request
      wire [SLOT_W:0] lane_sum;
      wire            next_group;

      assign lane_sum = {1'b0, base_addr[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB]} + {1'b0, slot};
      assign next_group = base_carry && lane_sum[SLOT_W];

      assign head_addr[source*SAW+:SAW] = next_group ?
          {base_addr[SAW-1:`SMN_SPAD_GROUP_LSB] + 1'b1, {(`SMN_SPAD_ROW_MSB - `SMN_SPAD_ROW_LSB + 1) {1'b0}},
           lane_sum[SLOT_W-1:0], base_addr[`SMN_SPAD_LANE_LSB-1:0]} :
          base_addr + {{(SAW - SLOT_W - 3) {1'b0}}, slot, 3'b000};
      assign head_last[source] = (remaining & ~lowest) == {LANES{1'b0}};
      assign nonempty[source] = count_reg != {COUNT_W{1'b0}};
      assign head_seq[source*SEQ_W+:SEQ_W] = seq_reg[rd_ptr_reg];
      assign count[source*COUNT_W+:COUNT_W] = count_reg;
      assign count_next[source*COUNT_W+:COUNT_W] = count_after;
    end
  endgenerate

  // the oldest entry goes next, one word a cycle, into the output register,
  // which holds each word until the error manager takes it
  wire out_free = !ev_valid_reg || ev_ready;
  // the byte bits of the address are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SAW-1:0] select_addr = head_addr[select*SAW+:SAW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire load = select_found && out_free;

  integer step;
  always @(*) begin
    select = {SRC_W{1'b0}};
    select_found = 1'b0;
    present = {NUM_SRC{1'b0}};
    for (step = 0; step < NUM_SRC; step = step + 1) begin
      if (nonempty[step] && (head_seq[step*SEQ_W+:SEQ_W] == next_reg)) begin
        select_found = 1'b1;
        select = select | step[SRC_W-1:0];
      end
    end
    if (load) begin
      present[select] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg     <= {SEQ_W{1'b0}};
      taken_reg    <= {SEQ_W{1'b0}};
      ev_valid_reg <= 1'b0;
      ev_last_reg  <= 1'b0;
      ev_unit_reg  <= {`SMN_UNIT_W{1'b0}};
    end else begin
      if (ev_valid_reg && ev_ready && ev_last_reg) begin
        taken_reg <= taken_reg + 1'b1;
      end
      if (out_free) begin
        ev_valid_reg <= select_found;
      end
      if (load) begin
        ev_last_reg <= head_last[select];
        ev_unit_reg <= SRC_UNIT[select*`SMN_UNIT_W+:`SMN_UNIT_W];
        if (head_last[select]) begin
          next_reg <= next_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ev_addr_reg <= select_addr[SAW-1:3];
    end
  end

  // only the code bits that a source can change are registered
  genvar code_bit;
  generate
    for (code_bit = 0; code_bit < CODE_W; code_bit = code_bit + 1) begin : g_code
      if (CODE_CHANGES[code_bit]) begin : g_changes
        reg code_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            code_reg <= CODE_NONE[code_bit];
          end else if (load) begin
            code_reg <= SRC_CODE[select*CODE_W+code_bit];
          end
        end

        assign ev_code[code_bit] = code_reg;
      end else begin : g_fixed
        assign ev_code[code_bit] = CODE_NONE[code_bit];
      end
    end
  endgenerate

  assign posted   = posted_reg;
  assign taken    = taken_reg;
  assign ev_valid = ev_valid_reg;
  assign ev_unit  = ev_unit_reg;
  assign ev_addr  = {{(`SMN_AXI_AW - SAW) {1'b0}}, ev_addr_reg, 3'b000};

endmodule
