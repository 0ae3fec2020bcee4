`include "smn_defs.vh"

module smn_cmdproc_fetch (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       start,
    input  wire [    `SMN_AXI_AW-1:0] start_addr,
    input  wire [`SMN_PROG_LEN_W-1:0] start_count,
    input  wire [`SMN_PROG_LEN_W-1:0] start_index,
    input  wire                       stop,
    output wire                       pf_req_valid,
    input  wire                       pf_req_ready,
    output wire [    `SMN_AXI_AW-1:0] pf_req_addr,
    output wire [                3:0] pf_req_beats,
    input  wire                       pf_rsp_valid,
    input  wire [    `SMN_AXI_DW-1:0] pf_rsp_data,
    input  wire                       pf_rsp_last,
    input  wire                       pf_rsp_err,
    output wire                       instr_valid,
    input  wire                       instr_ready,
    output wire [   `SMN_INSTR_W-1:0] instr_data,
    output wire [`SMN_PROG_LEN_W-1:0] instr_index,
    output wire [    `SMN_AXI_AW-1:0] instr_addr,
    output wire                       instr_end,
    output wire                       fetch_error,
    output wire                       fetch_idle
);

  localparam AW = `SMN_AXI_AW;
  localparam DW = `SMN_AXI_DW;
  localparam IW = `SMN_INSTR_W;
  localparam LEN_W = `SMN_PROG_LEN_W;
  localparam BUF_DEPTH = 64;
  localparam PTR_W = 6;
  localparam CNT_W = 7;
  localparam BEATS_W = LEN_W + 1;
  localparam BEAT_SHIFT = 5;
  localparam PAGE_BEATS = 128;
  localparam PAGE_MSB = 11;
  localparam MAX_BEATS = `SMN_BURST_MAX_BEATS;

  localparam RD_IDLE = 2'd0;
  localparam RD_LOW = 2'd1;
  localparam RD_HIGH = 2'd2;

  // request side
  reg                active_reg;
  reg                stopped_reg;
  reg                error_reg;
  reg  [     AW-1:0] req_addr_reg;
  reg  [BEATS_W-1:0] req_left_reg;
  reg                req_pending_reg;
  reg  [        3:0] req_beats_reg;
  reg  [     AW-1:0] req_issue_addr_reg;
  reg  [  CNT_W-1:0] reserved_reg;
  reg  [  CNT_W-1:0] outstanding_reg;

  // buffer pointers, in beats
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  CNT_W-1:0] stored_reg;

  // instruction assembly
  reg  [        1:0] rd_state_reg;
  reg                out_valid_reg;
  reg  [     IW-1:0] out_data_reg;
  reg  [  LEN_W-1:0] out_index_reg;
  reg  [     AW-1:0] out_addr_reg;
  reg  [  LEN_W-1:0] deliver_left_reg;

  wire [        7:0] page_room;
  wire [        3:0] beats_calc;
  wire [  CNT_W-1:0] room;
  wire               can_request;
  wire               req_fire;
  wire               rsp_keep;
  wire               rd_start;
  wire               ram_rd_en;
  wire [  PTR_W-1:0] ram_rd_addr;
  wire [     DW-1:0] ram_rd_data;

  // at most eight beats, ending at the page or the program end
  assign page_room = PAGE_BEATS[7:0] - {1'b0, req_addr_reg[PAGE_MSB:BEAT_SHIFT]};
  assign beats_calc = (page_room < MAX_BEATS && {{(BEATS_W - 8) {1'b0}}, page_room} < req_left_reg)
                    ? page_room[3:0]
                    : (req_left_reg < MAX_BEATS) ? req_left_reg[3:0] : MAX_BEATS[3:0];

  // the page number is incremented beside the burst size, which keeps the
  // 40-bit carry off the size logic
  wire [AW-PAGE_MSB-2:0] page_next = req_addr_reg[AW-1:PAGE_MSB+1] + 1'b1;
  wire [PAGE_MSB-BEAT_SHIFT:0] beat_next = req_addr_reg[PAGE_MSB:BEAT_SHIFT] + {3'd0, beats_calc};
  wire [AW-1:0] addr_next = ({4'd0, beats_calc} == page_room)
                          ? {page_next, {(PAGE_MSB + 1) {1'b0}}}
                          : {req_addr_reg[AW-1:PAGE_MSB+1], beat_next, {BEAT_SHIFT{1'b0}}};

  assign room = BUF_DEPTH[CNT_W-1:0] - reserved_reg;
  assign can_request = active_reg && !stopped_reg && !error_reg && !req_pending_reg
                     && (req_left_reg != {BEATS_W{1'b0}}) && ({3'd0, beats_calc} <= room);
  assign req_fire = req_pending_reg && pf_req_ready;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg      <= 1'b0;
      stopped_reg     <= 1'b0;
      error_reg       <= 1'b0;
      req_pending_reg <= 1'b0;
      reserved_reg    <= {CNT_W{1'b0}};
    end else begin
      if (start) begin
        active_reg   <= 1'b1;
        stopped_reg  <= 1'b0;
        error_reg    <= 1'b0;
        req_addr_reg <= start_addr;
        req_left_reg <= {start_count, 1'b0};
        reserved_reg <= {CNT_W{1'b0}};
      end else begin
        if (stop) begin
          stopped_reg <= 1'b1;
        end
        if (pf_rsp_valid && pf_rsp_err && active_reg) begin
          error_reg <= 1'b1;
        end
        if (can_request) begin
          req_pending_reg    <= 1'b1;
          req_beats_reg      <= beats_calc;
          req_issue_addr_reg <= req_addr_reg;
          req_addr_reg       <= addr_next;
          req_left_reg       <= req_left_reg - {{(BEATS_W - 4) {1'b0}}, beats_calc};
        end else if (req_fire) begin
          req_pending_reg <= 1'b0;
        end
        reserved_reg <= reserved_reg + (can_request ? {3'd0, beats_calc} : {CNT_W{1'b0}})
                      - (rd_start ? 7'd2 : 7'd0);
      end
    end
  end

  assign pf_req_valid = req_pending_reg;
  assign pf_req_addr  = req_issue_addr_reg;
  assign pf_req_beats = req_beats_reg;

  // a request taken in the cycle of an abort still returns its beats, so it
  // is counted like any other
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {CNT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg
                       + (req_fire ? {3'd0, req_beats_reg} : {CNT_W{1'b0}})
                       - (pf_rsp_valid ? {{(CNT_W - 1) {1'b0}}, 1'b1} : {CNT_W{1'b0}});
    end
  end

  // beats after an error are dropped with it
  assign rsp_keep = pf_rsp_valid && active_reg && !error_reg && !pf_rsp_err && !clear && !start;

  smn_ram_1r1w #(
      .WIDTH(DW),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (rsp_keep),
      .wr_addr(wr_ptr_reg),
      .wr_data(pf_rsp_data)
  );

  // instruction assembly, two beats per instruction
  assign rd_start = active_reg && !error_reg && (rd_state_reg == RD_IDLE) && !out_valid_reg
                  && (stored_reg >= 7'd2) && !clear && !start;
  assign ram_rd_en = rd_start || (rd_state_reg == RD_LOW);
  assign ram_rd_addr = rd_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || clear || start) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      stored_reg    <= {CNT_W{1'b0}};
      rd_state_reg  <= RD_IDLE;
      out_valid_reg <= 1'b0;
    end else begin
      if (rsp_keep) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_rd_en) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + (rsp_keep ? 7'd1 : 7'd0) - (rd_start ? 7'd2 : 7'd0);
      case (rd_state_reg)
        RD_IDLE: begin
          if (rd_start) begin
            rd_state_reg <= RD_LOW;
          end
        end
        RD_LOW: begin
          out_data_reg[DW-1:0] <= ram_rd_data;
          rd_state_reg         <= RD_HIGH;
        end
        default: begin
          out_data_reg[IW-1:DW] <= ram_rd_data;
          out_valid_reg         <= 1'b1;
          rd_state_reg          <= RD_IDLE;
        end
      endcase
      if (out_valid_reg && instr_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // index and address of the instruction at the output
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      deliver_left_reg <= {LEN_W{1'b0}};
    end else if (start) begin
      deliver_left_reg <= start_count;
      out_index_reg    <= start_index;
      out_addr_reg     <= start_addr;
    end else if (out_valid_reg && instr_ready) begin
      deliver_left_reg <= deliver_left_reg - 1'b1;
      out_index_reg    <= out_index_reg + 1'b1;
      out_addr_reg     <= out_addr_reg + `SMN_INSTR_BYTES;
    end
  end

  assign instr_valid = out_valid_reg && !error_reg;
  assign instr_data = out_data_reg;
  assign instr_index = out_index_reg;
  assign instr_addr = out_addr_reg;
  assign instr_end   = active_reg && !error_reg && !out_valid_reg
                     && (deliver_left_reg == {LEN_W{1'b0}});
  assign fetch_error = error_reg;
  assign fetch_idle = (outstanding_reg == {CNT_W{1'b0}}) && !req_pending_reg;

  // beats are counted, so the burst end flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = pf_rsp_last;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
