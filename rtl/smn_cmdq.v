`include "smn_defs.vh"

module smn_cmdq (
    input wire clk,
    input wire rst_n,
    input wire engine_rst_n,

    input  wire                       cfg_enable,
    input  wire [    `SMN_AXI_AW-1:0] cfg_ring_base,
    input  wire [`SMN_RING_IDX_W-1:0] cfg_ring_size,
    input  wire [`SMN_RING_IDX_W-1:0] ring_tail,
    input  wire                       ring_reset,
    output wire [`SMN_RING_IDX_W-1:0] ring_head,
    output wire                       ring_advance,
    output wire [`SMN_RING_IDX_W-1:0] ring_head_next,

    input wire sweep_done,
    input wire engine_halted,
    input wire engine_resetting,
    // the top level fixes this name, which is also a C library symbol
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    output wire                   fetch_req_valid,
    input  wire                   fetch_req_ready,
    output wire [`SMN_AXI_AW-1:0] fetch_req_addr,
    output wire [            3:0] fetch_req_beats,
    input  wire                   fetch_rsp_valid,
    input  wire [`SMN_AXI_DW-1:0] fetch_rsp_data,
    input  wire                   fetch_rsp_last,
    input  wire                   fetch_rsp_err,

    output wire                       job_start,
    output wire                       job_active,
    output wire [     `SMN_TAG_W-1:0] job_tag,
    output wire [    `SMN_AXI_AW-1:0] job_prog_addr,
    output wire [`SMN_PROG_LEN_W-1:0] job_prog_len,
    output wire [     `SMN_SEQ_W-1:0] job_seq_len,
    output wire [  `SMN_HIDDEN_W-1:0] job_hidden,
    output wire [   `SMN_HEADS_W-1:0] job_heads,
    output wire [     `SMN_FFN_W-1:0] job_ffn,
    output wire [    `SMN_MASK_W-1:0] job_mask,
    input  wire                       job_restart,

    input wire [7:0] sat_inc,

    input  wire                     retire_valid,
    input  wire [`SMN_STATUS_W-1:0] retire_status,
    input  wire [              7:0] retire_attempts,
    input  wire                     retire_record,
    input  wire [  `SMN_UNIT_W-1:0] retire_fault_unit,
    input  wire [  `SMN_CODE_W-1:0] retire_fault_code,
    input  wire [  `SMN_AXI_AW-1:0] retire_fault_addr,
    output wire                     retire_done,
    output wire [`SMN_STATUS_W-1:0] retire_done_status,
    output wire [   `SMN_TAG_W-1:0] retire_done_tag,
    output wire [              7:0] retire_done_retries,
    output wire [  `SMN_UNIT_W-1:0] retire_done_fault_unit,
    output wire [  `SMN_CODE_W-1:0] retire_done_fault_code,

    output wire                   rec_valid,
    input  wire                   rec_ready,
    output wire [`SMN_AXI_AW-1:0] rec_addr,
    output wire [`SMN_AXI_DW-1:0] rec_data,
    input  wire                   rec_done,
    input  wire                   rec_err,
    input  wire                   rec_timeout,

    output wire idle,

    output wire                   ev_valid,
    output wire [`SMN_CODE_W-1:0] ev_code,
    output wire [`SMN_UNIT_W-1:0] ev_unit,
    output wire [`SMN_AXI_AW-1:0] ev_addr,
    input  wire                   ev_ready
);

  localparam AW = `SMN_AXI_AW;
  localparam DW = `SMN_AXI_DW;
  localparam IDX_W = `SMN_RING_IDX_W;
  localparam SLOT_LSB = 6;
  localparam REC_W = AW + 104;
  localparam MASK_BLOCKS = 8;
  localparam MASK_BLOCK_W = `SMN_MASK_W / MASK_BLOCKS;
  localparam [3:0] DESC_BEATS = 4'd1;
  localparam [3:0] MASK_BEATS = 4'd2;

  // descriptor field limits
  localparam [`SMN_SEQ_W:0] SEQ_MIN = `SMN_SEQ_MIN;
  localparam [`SMN_SEQ_W:0] SEQ_MAX = `SMN_SEQ_MAX;
  localparam [`SMN_HEADS_W-1:0] HEADS_MAX = `SMN_HEADS_MAX;
  localparam [`SMN_HIDDEN_W-1:0] HIDDEN_MIN = `SMN_HIDDEN_MIN;
  localparam [`SMN_HIDDEN_W-1:0] HIDDEN_MAX = `SMN_HIDDEN_MAX;
  localparam [`SMN_FFN_W-1:0] FFN_MIN = 13'd32;
  localparam [`SMN_FFN_W-1:0] FFN_MAX = `SMN_FFN_MAX;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DESC_REQ = 4'd1;
  localparam [3:0] ST_DESC_WAIT = 4'd2;
  localparam [3:0] ST_DESC_CHECK = 4'd3;
  localparam [3:0] ST_MASK_REQ = 4'd4;
  localparam [3:0] ST_MASK_WAIT = 4'd5;
  localparam [3:0] ST_MASK_SCAN = 4'd6;
  localparam [3:0] ST_MASK_CHECK = 4'd7;
  localparam [3:0] ST_START = 4'd8;
  localparam [3:0] ST_RUN = 4'd9;
  localparam [3:0] ST_HOLD = 4'd10;
  localparam [3:0] ST_REC_REQ = 4'd11;
  localparam [3:0] ST_REC_WAIT = 4'd12;

  reg                      record_fault_reg;
  reg  [              3:0] state_reg;
  reg  [        IDX_W-1:0] head_reg;
  reg  [    AW-1:SLOT_LSB] slot_addr_reg;
  reg                      job_active_reg;
  reg                      fetch_err_reg;
  reg                      mask_beat_reg;
  reg  [           DW-1:0] desc_reg;
  reg  [  `SMN_MASK_W-1:0] mask_reg;
  reg  [  MASK_BLOCKS-1:0] mask_any_reg;
  reg  [             31:0] cycles_reg;
  reg  [             31:0] sat_count_reg;

  // retirement
  reg  [`SMN_STATUS_W-1:0] retire_status_reg;
  reg  [              7:0] retire_retries_reg;
  reg  [  `SMN_UNIT_W-1:0] retire_unit_reg;
  reg  [  `SMN_CODE_W-1:0] retire_code_reg;
  reg  [        REC_W-1:0] rec_data_reg;
  reg                      retire_done_reg;

  // events
  reg                      ev_valid_reg;
  reg  [  `SMN_CODE_W-1:0] ev_code_reg;
  reg  [           AW-1:0] ev_addr_reg;

  // the ring base is a multiple of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SLOT_LSB-1:0] unused_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     fetch_allowed;
  wire [    AW-1:SLOT_LSB] slot_addr;
  wire [           AW-1:0] desc_addr;
  wire [           AW-1:0] prog_addr;
  wire [           AW-1:0] mask_addr;
  wire [             31:0] desc_word          [0:7];
  wire [   `SMN_SEQ_W-1:0] seq_len;
  wire [ `SMN_HEADS_W-1:0] heads;
  wire [`SMN_HIDDEN_W-1:0] hidden;
  wire [   `SMN_FFN_W-1:0] ffn;
  wire [             15:0] prog_len;
  wire [             15:0] heads_allowed;
  wire                     desc_bad;
  wire [        IDX_W-1:0] head_next;
  wire                     head_wraps;
  wire [ MASK_BLOCK_W-1:0] last_block_mask;
  reg  [  MASK_BLOCKS-1:0] mask_any_next;
  wire                     record_withdrawn;
  wire                     finish_now;
  wire [`SMN_STATUS_W-1:0] finish_status;

  genvar w;
  generate
    for (w = 0; w < 8; w = w + 1) begin : g_word
      assign desc_word[w] = desc_reg[32*w+:32];
    end
  endgenerate

  // descriptor fields
  assign prog_addr = {desc_word[`SMN_DESC_PROG_HI_WORD][7:0], desc_word[`SMN_DESC_PROG_LO_WORD]};
  assign mask_addr = {desc_word[`SMN_DESC_MASK_HI_WORD][7:0], desc_word[`SMN_DESC_MASK_LO_WORD]};
  assign prog_len = desc_word[`SMN_DESC_PROG_HI_WORD][31:16];
  assign seq_len = desc_word[`SMN_DESC_SHAPE_WORD][9:0];
  assign heads = desc_word[`SMN_DESC_SHAPE_WORD][20:16];
  assign hidden = desc_word[`SMN_DESC_WIDTH_WORD][10:0];
  assign ffn = desc_word[`SMN_DESC_WIDTH_WORD][28:16];

  // heads that divide the hidden size, one row per multiple of 64, bit h-1 for h heads
  function [15:0] heads_dividing;
    input [4:0] multiple;
    begin
      case (multiple)
        5'd1, 5'd2, 5'd4, 5'd8, 5'd16: heads_dividing = 16'h808b;
        5'd3, 5'd6, 5'd12: heads_dividing = 16'h88af;
        5'd5, 5'd10: heads_dividing = 16'h829b;
        5'd7, 5'd14: heads_dividing = 16'ha0cb;
        5'd9: heads_dividing = 16'h89af;
        5'd11: heads_dividing = 16'h848b;
        5'd13: heads_dividing = 16'h908b;
        5'd15: heads_dividing = 16'hcabf;
        default: heads_dividing = 16'h0000;
      endcase
    end
  endfunction

  assign heads_allowed = heads_dividing(hidden[10:6]);

  assign desc_bad =
      (desc_word[`SMN_DESC_PROG_LO_WORD][5:0] != 6'd0) ||
      (desc_word[`SMN_DESC_PROG_HI_WORD][15:8] != 8'd0) ||
      (prog_len == 16'd0) ||
      (desc_word[`SMN_DESC_MASK_LO_WORD][5:0] != 6'd0) ||
      (desc_word[`SMN_DESC_MASK_HI_WORD][31:8] != 24'd0) ||
      ({1'b0, seq_len} < SEQ_MIN) || ({1'b0, seq_len} > SEQ_MAX) ||
      (desc_word[`SMN_DESC_SHAPE_WORD][15:10] != 6'd0) ||
      (heads == {`SMN_HEADS_W{1'b0}}) || (heads > HEADS_MAX) ||
      (desc_word[`SMN_DESC_SHAPE_WORD][31:21] != 11'd0) ||
      (hidden[5:0] != 6'd0) || (hidden < HIDDEN_MIN) || (hidden > HIDDEN_MAX) ||
      (desc_word[`SMN_DESC_WIDTH_WORD][15:11] != 5'd0) ||
      (ffn[4:0] != 5'd0) || (ffn < FFN_MIN) || (ffn > FFN_MAX) ||
      (desc_word[`SMN_DESC_WIDTH_WORD][31:29] != 3'd0) ||
      (desc_word[`SMN_DESC_FLAGS_WORD] != 32'd0) ||
      !heads_allowed[heads[3:0]-4'd1];

  // valid tokens per block of 64, the block holding token L is partial
  assign last_block_mask = ~({MASK_BLOCK_W{1'b1}} << seq_len[5:0]);

  genvar b;
  generate
    for (b = 0; b < MASK_BLOCKS; b = b + 1) begin : g_mask_block
      localparam [3:0] BLOCK = b;
      always @(*) begin
        if (BLOCK < seq_len[9:6]) begin
          mask_any_next[b] = |mask_reg[b*MASK_BLOCK_W+:MASK_BLOCK_W];
        end else if (BLOCK == seq_len[9:6]) begin
          mask_any_next[b] = |(mask_reg[b*MASK_BLOCK_W+:MASK_BLOCK_W] & last_block_mask);
        end else begin
          mask_any_next[b] = 1'b0;
        end
      end
    end
  endgenerate

  // fetch and ring head
  assign unused_base = cfg_ring_base[SLOT_LSB-1:0];
  // a failed record write halts the engine a few cycles later, so the next
  // fetch is held from the write response until the engine reset
  assign fetch_allowed = cfg_enable && sweep_done && !engine_halted && !engine_resetting &&
      !record_fault_reg && (head_reg != ring_tail);
  assign slot_addr = cfg_ring_base[AW-1:SLOT_LSB] + {{(AW - SLOT_LSB - IDX_W) {1'b0}}, head_reg};
  assign desc_addr = {slot_addr_reg, `SMN_SLOT_DESC};
  assign head_wraps = (head_reg + {{(IDX_W - 1) {1'b0}}, 1'b1}) == cfg_ring_size;
  assign head_next = head_wraps ? {IDX_W{1'b0}} : head_reg + {{(IDX_W - 1) {1'b0}}, 1'b1};

  // An engine reset withdraws a record that the DMA has not taken, because an
  // orphan on the record ID can hold it back until rst_n. The job then
  // retires ENGINE_RESET without a record.
  assign record_withdrawn = (state_reg == ST_REC_REQ) && !rec_ready && engine_resetting;

  // a record error turns the status into an engine fault
  assign finish_now = (retire_valid && !retire_record) || (state_reg == ST_REC_WAIT && rec_done) ||
      record_withdrawn;
  assign finish_status = record_withdrawn ? `SMN_STATUS_ENGINE_RESET :
      (state_reg == ST_REC_WAIT && rec_err) ? `SMN_STATUS_ENGINE_FAULT :
      (retire_valid ? retire_status : retire_status_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {IDX_W{1'b0}};
    end else if (ring_reset) begin
      head_reg <= {IDX_W{1'b0}};
    end else if (finish_now) begin
      head_reg <= head_next;
    end
  end

  // record fault
  always @(posedge clk) begin
    if (!rst_n || !engine_rst_n) begin
      record_fault_reg <= 1'b0;
    end else if (state_reg == ST_REC_WAIT && rec_done && rec_err) begin
      record_fault_reg <= 1'b1;
    end
  end

  // job sequencing
  always @(posedge clk) begin
    if (!rst_n || !engine_rst_n) begin
      state_reg       <= ST_IDLE;
      job_active_reg  <= 1'b0;
      fetch_err_reg   <= 1'b0;
      mask_beat_reg   <= 1'b0;
      ev_valid_reg    <= 1'b0;
      ev_code_reg     <= `SMN_EV_NONE;
      ev_addr_reg     <= {AW{1'b0}};
      retire_done_reg <= 1'b0;
    end else begin
      retire_done_reg <= 1'b0;
      if (ev_ready) begin
        ev_valid_reg <= 1'b0;
      end
      case (state_reg)
        ST_IDLE: begin
          if (fetch_allowed) begin
            job_active_reg <= 1'b1;
            state_reg      <= ST_DESC_REQ;
          end
        end
        // an abort withdraws a request that the DMA has not taken
        ST_DESC_REQ: begin
          fetch_err_reg <= 1'b0;
          if (fetch_req_ready) begin
            state_reg <= ST_DESC_WAIT;
          end else if (abort) begin
            state_reg <= ST_HOLD;
          end
        end
        ST_DESC_WAIT: begin
          if (fetch_rsp_valid) begin
            fetch_err_reg <= fetch_err_reg || fetch_rsp_err;
            if (fetch_rsp_last) begin
              state_reg <= (fetch_err_reg || fetch_rsp_err || abort) ? ST_HOLD : ST_DESC_CHECK;
            end
          end
        end
        ST_DESC_CHECK: begin
          if (abort) begin
            state_reg <= ST_HOLD;
          end else if (desc_bad) begin
            ev_valid_reg <= 1'b1;
            ev_code_reg  <= `SMN_EV_BAD_DESC;
            ev_addr_reg  <= desc_addr;
            state_reg    <= ST_HOLD;
          end else begin
            state_reg <= ST_MASK_REQ;
          end
        end
        ST_MASK_REQ: begin
          fetch_err_reg <= 1'b0;
          mask_beat_reg <= 1'b0;
          if (fetch_req_ready) begin
            state_reg <= ST_MASK_WAIT;
          end else if (abort) begin
            state_reg <= ST_HOLD;
          end
        end
        ST_MASK_WAIT: begin
          if (fetch_rsp_valid) begin
            fetch_err_reg <= fetch_err_reg || fetch_rsp_err;
            mask_beat_reg <= 1'b1;
            if (fetch_rsp_last) begin
              state_reg <= (fetch_err_reg || fetch_rsp_err || abort) ? ST_HOLD : ST_MASK_SCAN;
            end
          end
        end
        ST_MASK_SCAN: begin
          state_reg <= abort ? ST_HOLD : ST_MASK_CHECK;
        end
        ST_MASK_CHECK: begin
          if (abort) begin
            state_reg <= ST_HOLD;
          end else if (mask_any_reg == {MASK_BLOCKS{1'b0}}) begin
            ev_valid_reg <= 1'b1;
            ev_code_reg  <= `SMN_EV_MASK_EMPTY;
            ev_addr_reg  <= mask_addr;
            state_reg    <= ST_HOLD;
          end else begin
            state_reg <= ST_START;
          end
        end
        // an abort that rises in this cycle cancels the start
        ST_START: begin
          state_reg <= abort ? ST_HOLD : ST_RUN;
        end
        ST_RUN, ST_HOLD: begin
          if (retire_valid) begin
            if (retire_record) begin
              state_reg <= ST_REC_REQ;
            end else begin
              job_active_reg  <= 1'b0;
              retire_done_reg <= 1'b1;
              state_reg       <= ST_IDLE;
            end
          end else if (job_restart && state_reg == ST_HOLD) begin
            state_reg <= ST_DESC_REQ;
          end
        end
        ST_REC_REQ: begin
          if (rec_ready) begin
            state_reg <= ST_REC_WAIT;
          end else if (engine_resetting) begin
            job_active_reg  <= 1'b0;
            retire_done_reg <= 1'b1;
            state_reg       <= ST_IDLE;
          end
        end
        ST_REC_WAIT: begin
          if (rec_done) begin
            // the DMA has logged a record time-out already
            if (rec_err && !rec_timeout) begin
              ev_valid_reg <= 1'b1;
              ev_code_reg  <= `SMN_EV_RECORD_ERR;
              ev_addr_reg  <= rec_addr;
            end
            job_active_reg  <= 1'b0;
            retire_done_reg <= 1'b1;
            state_reg       <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // fetch data
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && fetch_allowed) begin
      slot_addr_reg <= slot_addr;
      desc_reg      <= {DW{1'b0}};
    end
    if (state_reg == ST_DESC_WAIT && fetch_rsp_valid && !fetch_rsp_err) begin
      desc_reg <= fetch_rsp_data;
    end
    if (state_reg == ST_MASK_WAIT && fetch_rsp_valid) begin
      if (mask_beat_reg) begin
        mask_reg[`SMN_MASK_W-1:DW] <= fetch_rsp_data;
      end else begin
        mask_reg[DW-1:0] <= fetch_rsp_data;
      end
    end
    mask_any_reg <= mask_any_next;
  end

  // cycles and saturations for the record
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      cycles_reg <= 32'd0;
    end else if (state_reg <= ST_HOLD && !retire_valid) begin
      cycles_reg <= cycles_reg + 32'd1;
    end
    if (state_reg == ST_IDLE || job_start || job_restart) begin
      sat_count_reg <= 32'd0;
    end else begin
      sat_count_reg <= sat_count_reg + {24'd0, sat_inc};
    end
  end

  // retirement and completion record

  always @(posedge clk) begin
    if (retire_valid) begin
      retire_status_reg <= retire_status;
      retire_retries_reg <= retire_attempts - 8'd1;
      retire_unit_reg <= retire_fault_unit;
      retire_code_reg <= retire_fault_code;
      rec_data_reg <= {
        retire_fault_addr, cycles_reg, sat_count_reg, desc_word[`SMN_DESC_TAG_WORD], retire_status
      };
    end
    if (finish_now) begin
      retire_status_reg <= finish_status;
    end
  end

  assign ring_head = head_reg;
  assign ring_advance = finish_now;
  assign ring_head_next = head_next;
  assign fetch_req_valid = (state_reg == ST_DESC_REQ) || (state_reg == ST_MASK_REQ);
  assign fetch_req_addr = (state_reg == ST_MASK_REQ) ? mask_addr : desc_addr;
  assign fetch_req_beats = (state_reg == ST_MASK_REQ) ? MASK_BEATS : DESC_BEATS;

  assign job_start = (state_reg == ST_START) && !abort;
  assign job_active = job_active_reg;
  assign job_tag = desc_word[`SMN_DESC_TAG_WORD];
  assign job_prog_addr = prog_addr;
  assign job_prog_len = prog_len;
  assign job_seq_len = seq_len;
  assign job_hidden = hidden;
  assign job_heads = heads;
  assign job_ffn = ffn;
  assign job_mask = mask_reg;

  assign retire_done = retire_done_reg;
  assign retire_done_status = retire_status_reg;
  assign retire_done_tag = desc_word[`SMN_DESC_TAG_WORD];
  assign retire_done_retries = retire_retries_reg;
  assign retire_done_fault_unit = retire_unit_reg;
  assign retire_done_fault_code = retire_code_reg;

  assign rec_valid = (state_reg == ST_REC_REQ);
  assign rec_addr = {slot_addr_reg, `SMN_SLOT_RECORD};
  assign rec_data = {
    {(DW - REC_W - 24) {1'b0}},
    rec_data_reg[REC_W-1:`SMN_STATUS_W],
    1'b1,
    retire_code_reg[6:4],
    retire_unit_reg,
    retire_code_reg,
    retire_retries_reg,
    rec_data_reg[`SMN_STATUS_W-1:0]
  };

  // a held event keeps the drain and the engine reset waiting
  assign idle = ((state_reg == ST_IDLE) || (state_reg == ST_RUN) || (state_reg == ST_HOLD)) &&
      !ev_valid_reg;

  assign ev_valid = ev_valid_reg;
  assign ev_code = ev_code_reg;
  assign ev_unit = `SMN_UNIT_CMDQ;
  assign ev_addr = ev_addr_reg;

endmodule
