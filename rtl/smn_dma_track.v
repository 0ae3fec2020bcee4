`include "smn_defs.vh"

module smn_dma_track #(
    parameter DEPTH        = 32,
    parameter INFO_W       = 8,
    parameter RESPONSE_LAG = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       engine_rst_n,
    input  wire                       abort_mark,
    input  wire [               31:0] now,
    input  wire [               31:0] cfg_timeout,
    input  wire                       push,
    input  wire [    `SMN_AXI_AW-1:0] push_addr,
    input  wire [         INFO_W-1:0] push_info,
    input  wire                       push_orphan,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       live,
    output wire                       orphans,
    output wire                       head_valid,
    output wire [    `SMN_AXI_AW-1:0] head_addr,
    output wire [         INFO_W-1:0] head_info,
    output wire                       head_drop,
    output wire                       head_orphan,
    input  wire                       pop,
    output wire                       tmo_valid,
    output wire [    `SMN_AXI_AW-1:0] tmo_addr,
    output wire [         INFO_W-1:0] tmo_info,
    output wire                       tmo_head,
    input  wire                       tmo_take
);

  localparam AW = `SMN_AXI_AW;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);

  reg  [    AW-1:0] addr_mem           [0:DEPTH-1];
  reg  [      31:0] time_mem           [0:DEPTH-1];
  reg  [INFO_W-1:0] info_mem           [0:DEPTH-1];

  reg  [ PTR_W-1:0] head_reg;
  reg  [ PTR_W-1:0] tail_reg;
  reg  [ CNT_W-1:0] count_reg;
  reg  [ CNT_W-1:0] orphan_reg;
  reg  [ CNT_W-1:0] drop_reg;

  reg               start_valid_reg;
  reg  [ PTR_W-1:0] start_index_reg;
  reg  [      31:0] start_reg;
  reg               age_valid_reg;
  reg  [ PTR_W-1:0] age_index_reg;
  reg  [      31:0] age_reg;
  // each tracker keeps its own limit beside its age compare rather than
  // sharing one register across both halves of the unit
  (* keep *)
  reg  [      31:0] limit_reg;
  (* keep *)
  reg               enable_reg;

  wire [ PTR_W-1:0] live_index;
  wire              has_live;
  wire              live_pops;
  wire [ CNT_W-1:0] count_next;
  wire [ CNT_W-1:0] orphan_mid;
  wire [ CNT_W-1:0] drop_mid;
  wire              push_counts_orphan;
  wire              live_moves;

  assign live_index = head_reg + orphan_reg[PTR_W-1:0];
  assign has_live = (count_reg != orphan_reg);
  assign live_pops = pop && (orphan_reg == {CNT_W{1'b0}});

  assign count = count_reg;
  assign live = has_live;
  assign orphans = (orphan_reg != {CNT_W{1'b0}});

  assign head_valid = (count_reg != {CNT_W{1'b0}});
  assign head_addr = addr_mem[head_reg];
  assign head_info = info_mem[head_reg];
  assign head_drop = (drop_reg != {CNT_W{1'b0}});
  assign head_orphan = orphans;

  // the tracker reads the time base through kept copies of its own, one
  // cycle late, to keep the loads of the counter low
  // stamps and ages read equal copies, so no age changes, and the copies
  // leave reset one count behind. The age subtract has a copy apart because
  // the time table loads the stamp copy too heavily for it.
  (* keep *)
  reg [31:0] now_reg;
  (* keep *)
  reg [31:0] age_now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg     <= 32'hffff_ffff;
      age_now_reg <= 32'hffff_ffff;
    end else begin
      now_reg     <= now;
      age_now_reg <= now;
    end
  end

  // entries
  always @(posedge clk) begin
    if (push) begin
      addr_mem[tail_reg] <= push_addr;
      time_mem[tail_reg] <= now_reg;
      info_mem[tail_reg] <= push_info;
    end
  end

  // orphans and dropped entries form a prefix of the queue
  assign push_counts_orphan = push && push_orphan;
  assign count_next = count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
  assign orphan_mid = orphan_reg - {{(CNT_W - 1) {1'b0}}, pop && orphans} +
      {{(CNT_W - 1) {1'b0}}, tmo_take} + {{(CNT_W - 1) {1'b0}}, push_counts_orphan};
  assign drop_mid = drop_reg - {{(CNT_W - 1) {1'b0}}, pop && head_drop};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {PTR_W{1'b0}};
      tail_reg   <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
      orphan_reg <= {CNT_W{1'b0}};
      drop_reg   <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_next;
      if (!engine_rst_n) begin
        orphan_reg <= count_next;
        drop_reg   <= count_next;
      end else begin
        orphan_reg <= orphan_mid;
        if (abort_mark) begin
          drop_reg <= count_next;
        end else if (orphan_mid > drop_mid) begin
          drop_reg <= orphan_mid;
        end else begin
          drop_reg <= drop_mid;
        end
      end
    end
  end

  // only the oldest live entry is timed, because it always expires first
  //
  // Its start time is read in one cycle and subtracted in the next, so the age
  // is one cycle behind the clock. With the limit lowered by one and raised by
  // the cycles a response takes from the bus to the pop, an entry whose
  // handshake was in cycle T is orphaned in cycle T + timeout + RESPONSE_LAG,
  // and a response that was on the bus by T + timeout pops no later and wins.
  // A move of the oldest live entry empties both stages, so no age is taken
  // for the entry behind it.
  assign live_moves = live_pops || tmo_take || push_counts_orphan || !engine_rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= 1'b0;
      age_valid_reg <= 1'b0;
      limit_reg <= 32'd0;
      enable_reg <= 1'b0;
    end else begin
      start_valid_reg <= has_live && (cfg_timeout != 32'd0) && !live_moves;
      age_valid_reg <= start_valid_reg && !live_moves;
      limit_reg <= cfg_timeout + RESPONSE_LAG - 32'd1;
      enable_reg <= (cfg_timeout != 32'd0);
    end
  end

  always @(posedge clk) begin
    start_index_reg <= live_index;
    start_reg <= time_mem[live_index];
    age_index_reg <= start_index_reg;
    age_reg <= age_now_reg - start_reg;
  end

  assign tmo_valid = age_valid_reg && (age_reg >= limit_reg) && enable_reg &&
      has_live && (age_index_reg == live_index) && !live_pops && engine_rst_n;
  assign tmo_addr = addr_mem[age_index_reg];
  assign tmo_info = info_mem[age_index_reg];
  assign tmo_head = !orphans;

endmodule
