`include "smn_defs.vh"

module smn_scoreboard (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         enter,
    input  wire [                  2:0] enter_port,
    input  wire                         cand_rd0_en,
    input  wire [ `SMN_SPAD_LINE_W-1:0] cand_rd0_lo,
    input  wire [ `SMN_SPAD_LINE_W-1:0] cand_rd0_hi,
    input  wire                         cand_rd1_en,
    input  wire [ `SMN_SPAD_LINE_W-1:0] cand_rd1_lo,
    input  wire [ `SMN_SPAD_LINE_W-1:0] cand_rd1_hi,
    input  wire                         cand_wr_en,
    input  wire [ `SMN_SPAD_LINE_W-1:0] cand_wr_lo,
    input  wire [ `SMN_SPAD_LINE_W-1:0] cand_wr_hi,
    input  wire                         cand_mem_en,
    input  wire                         cand_mem_write,
    input  wire [    `SMN_MEM_LO_W-1:0] cand_mem_lo,
    input  wire [  `SMN_MEM_LINE_W-1:0] cand_mem_hi,
    output wire                         room,
    output wire [                  2:0] enter_slot,
    output wire                         empty,
    input  wire [                  5:0] start,
    output wire [                  5:0] head_go,
    output wire [                 17:0] head_slot,
    input  wire                         ld_done,
    input  wire                         st_read_done,
    input  wire                         st_done,
    input  wire                         tile_done,
    input  wire                         sx_done,
    input  wire                         ln_done,
    input  wire                         half_load,
    input  wire                         half_load_half,
    input  wire [`SMN_SUB_BLOCKS_W-1:0] half_load_blocks,
    input  wire                         half_load_first,
    input  wire                         wt_block_ok,
    input  wire                         half_consume,
    input  wire                         half_consume_half,
    input  wire                         tc_fire,
    input  wire                         tc_release,
    input  wire                         tc_half,
    input  wire                         tc_loaded,
    output wire [                  1:0] half_empty,
    output wire [                  1:0] half_ready,
    output wire [`SMN_SUB_BLOCKS_W-1:0] half_ok0,
    output wire [`SMN_SUB_BLOCKS_W-1:0] half_ok1,
    output wire                         halves_idle,
    output wire                         first_loaded
);

  localparam ENTRIES = 8;
  localparam ID_W = 3;
  localparam PTR_W = ID_W + 1;
  localparam PORTS = 6;
  localparam DONE_PORTS = PORTS - 1;

  localparam [2:0] PORT_LD = 3'd0;
  localparam [2:0] PORT_ST = 3'd1;
  localparam [2:0] PORT_TILE = 3'd2;
  localparam [2:0] PORT_SX = 3'd3;
  localparam [2:0] PORT_LN = 3'd4;
  localparam [2:0] PORT_FENCE = 3'd5;

  localparam HALF_EMPTY = 2'd0;
  localparam HALF_LOADING = 2'd1;
  localparam HALF_DRAINING = 2'd2;

  // window entries
  reg [         ENTRIES-1:0] valid_reg;
  reg [         ENTRIES-1:0] released_reg;
  reg [         ENTRIES-1:0] fence_reg;
  reg [         ENTRIES-1:0] rd0_en_reg;
  reg [         ENTRIES-1:0] rd1_en_reg;
  reg [         ENTRIES-1:0] wr_en_reg;
  reg [         ENTRIES-1:0] mem_en_reg;
  reg [         ENTRIES-1:0] mem_write_reg;
  reg [`SMN_SPAD_LINE_W-1:0] rd0_lo_reg    [      0:ENTRIES-1];
  reg [`SMN_SPAD_LINE_W-1:0] rd0_hi_reg    [      0:ENTRIES-1];
  reg [`SMN_SPAD_LINE_W-1:0] rd1_lo_reg    [      0:ENTRIES-1];
  reg [`SMN_SPAD_LINE_W-1:0] rd1_hi_reg    [      0:ENTRIES-1];
  reg [`SMN_SPAD_LINE_W-1:0] wr_lo_reg     [      0:ENTRIES-1];
  reg [`SMN_SPAD_LINE_W-1:0] wr_hi_reg     [      0:ENTRIES-1];
  reg [   `SMN_MEM_LO_W-1:0] mem_lo_reg    [      0:ENTRIES-1];
  reg [ `SMN_MEM_LINE_W-1:0] mem_hi_reg    [      0:ENTRIES-1];

  // older entries each entry waits for: while their scratchpad ranges are
  // held, or until they complete
  reg [         ENTRIES-2:0] wait_range_reg[      0:ENTRIES-1];
  reg [         ENTRIES-2:0] wait_done_reg [      0:ENTRIES-1];

  // step order of each port: entered, started, read (stores) and done
  reg [            ID_W-1:0] order_reg     [0:PORTS*ENTRIES-1];
  reg [           PTR_W-1:0] tail_reg      [        0:PORTS-1];
  reg [           PTR_W-1:0] start_ptr_reg [        0:PORTS-1];
  reg [            ID_W-1:0] done_ptr_reg  [   0:DONE_PORTS-1];
  reg [            ID_W-1:0] read_ptr_reg;

  // ranges are half-open, so touching ranges do not conflict
  function automatic spad_overlap;
    input [`SMN_SPAD_LINE_W-1:0] a_lo;
    input [`SMN_SPAD_LINE_W-1:0] a_hi;
    input [`SMN_SPAD_LINE_W-1:0] b_lo;
    input [`SMN_SPAD_LINE_W-1:0] b_hi;
    begin
      spad_overlap = (a_lo < b_hi) && (b_lo < a_hi);
    end
  endfunction

  function automatic mem_overlap;
    input [`SMN_MEM_LO_W-1:0] a_lo;
    input [`SMN_MEM_LINE_W-1:0] a_hi;
    input [`SMN_MEM_LO_W-1:0] b_lo;
    input [`SMN_MEM_LINE_W-1:0] b_hi;
    begin
      mem_overlap = ({1'b0, a_lo} < b_hi) && ({1'b0, b_lo} < a_hi);
    end
  endfunction

  function automatic [ENTRIES-1:0] one_hot;
    input take;
    input [ID_W-1:0] id;
    begin
      one_hot = take ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << id) : {ENTRIES{1'b0}};
    end
  endfunction

  // an entry never waits on itself, so a wait row is stored without its
  // diagonal bit
  function automatic [ENTRIES-2:0] drop_self;
    input [ENTRIES-1:0] row;
    input integer self;
    integer i;
    begin
      for (i = 0; i < ENTRIES - 1; i = i + 1) begin
        drop_self[i] = (i < self) ? row[i] : row[i+1];
      end
    end
  endfunction

  function automatic [ENTRIES-1:0] add_self;
    input [ENTRIES-2:0] row;
    input integer self;
    integer i;
    begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (i < self) begin
          add_self[i] = row[i];
        end else if (i > self) begin
          add_self[i] = row[i-1];
        end else begin
          add_self[i] = 1'b0;
        end
      end
    end
  endfunction

  wire [ENTRIES-1:0] wait_range[0:ENTRIES-1];
  wire [ENTRIES-1:0] wait_done [0:ENTRIES-1];
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_wait
      assign wait_range[g] = add_self(wait_range_reg[g], g);
      assign wait_done[g]  = add_self(wait_done_reg[g], g);
    end
  endgenerate

  // the new step against every entry, all of which are older
  wire                  cand_fence = enter_port == PORT_FENCE;
  reg     [ENTRIES-1:0] range_hit;
  reg     [ENTRIES-1:0] done_hit;
  reg                   read_after_write;
  reg                   write_after_read;
  reg                   write_after_write;
  reg                   memory_order;
  integer               e;
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      read_after_write = wr_en_reg[e] &&
          ((cand_rd0_en && spad_overlap(cand_rd0_lo, cand_rd0_hi, wr_lo_reg[e], wr_hi_reg[e])) ||
           (cand_rd1_en && spad_overlap(cand_rd1_lo, cand_rd1_hi, wr_lo_reg[e], wr_hi_reg[e])));
      write_after_read = cand_wr_en &&
          ((rd0_en_reg[e] && spad_overlap(cand_wr_lo, cand_wr_hi, rd0_lo_reg[e], rd0_hi_reg[e])) ||
           (rd1_en_reg[e] && spad_overlap(cand_wr_lo, cand_wr_hi, rd1_lo_reg[e], rd1_hi_reg[e])));
      write_after_write = cand_wr_en && wr_en_reg[e] &&
          spad_overlap(cand_wr_lo, cand_wr_hi, wr_lo_reg[e], wr_hi_reg[e]);
      memory_order = cand_mem_en && mem_en_reg[e] && (cand_mem_write || mem_write_reg[e])
                   && mem_overlap(cand_mem_lo, cand_mem_hi, mem_lo_reg[e], mem_hi_reg[e]);
      range_hit[e] = valid_reg[e] && !released_reg[e]
                   && (read_after_write || write_after_read || write_after_write);
      done_hit[e] = valid_reg[e] && (memory_order || fence_reg[e] || cand_fence);
    end
  end

  // lowest free entry
  reg [ID_W-1:0] free_id;
  always @(*) begin
    free_id = {ID_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e]) begin
        free_id = e[ID_W-1:0];
      end
    end
  end

  // an entry waits while any entry it depends on still holds it back
  wire [ENTRIES-1:0] holds_range = valid_reg & ~released_reg;
  reg  [ENTRIES-1:0] blocked;
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      blocked[e] = |(wait_range[e] & holds_range) || |(wait_done[e] & valid_reg);
    end
  end

  // port heads and completions
  reg [DONE_PORTS-1:0] port_done;
  always @(*) begin
    port_done[PORT_LD]   = ld_done;
    port_done[PORT_ST]   = st_done;
    port_done[PORT_TILE] = tile_done;
    port_done[PORT_SX]   = sx_done;
    port_done[PORT_LN]   = ln_done;
  end

  reg [ID_W-1:0] start_id[0:PORTS-1];
  reg [ID_W-1:0] done_id[0:DONE_PORTS-1];
  reg [PORTS-1:0] waiting;
  integer p;
  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      start_id[p] = order_reg[{p[2:0], start_ptr_reg[p][ID_W-1:0]}];
      waiting[p]  = tail_reg[p] != start_ptr_reg[p];
    end
    for (p = 0; p < DONE_PORTS; p = p + 1) begin
      done_id[p] = order_reg[{p[2:0], done_ptr_reg[p]}];
    end
  end

  // a fence completes as it starts
  reg [ENTRIES-1:0] retiring;
  integer r;
  always @(*) begin
    retiring = one_hot(start[PORT_FENCE], start_id[PORT_FENCE]);
    for (r = 0; r < DONE_PORTS; r = r + 1) begin
      retiring = retiring | one_hot(port_done[r], done_id[r]);
    end
  end
  wire [ID_W-1:0] read_id = order_reg[{PORT_ST, read_ptr_reg}];

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_head
      assign head_go[g] = waiting[g] && !blocked[start_id[g]];
      assign head_slot[ID_W*g+:ID_W] = start_id[g];
    end
  endgenerate

  // allocate, release and retire
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg    <= {ENTRIES{1'b0}};
      read_ptr_reg <= {ID_W{1'b0}};
      for (p = 0; p < PORTS; p = p + 1) begin
        tail_reg[p]      <= {PTR_W{1'b0}};
        start_ptr_reg[p] <= {PTR_W{1'b0}};
      end
      for (p = 0; p < DONE_PORTS; p = p + 1) begin
        done_ptr_reg[p] <= {ID_W{1'b0}};
      end
    end else begin
      valid_reg <= (valid_reg & ~retiring) | one_hot(enter, free_id);
      for (p = 0; p < PORTS; p = p + 1) begin
        if (enter && (enter_port == p[2:0])) begin
          tail_reg[p] <= tail_reg[p] + 1'b1;
        end
        if (start[p]) begin
          start_ptr_reg[p] <= start_ptr_reg[p] + 1'b1;
        end
      end
      for (p = 0; p < DONE_PORTS; p = p + 1) begin
        if (port_done[p]) begin
          done_ptr_reg[p] <= done_ptr_reg[p] + 1'b1;
        end
      end
      if (st_read_done) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
    end
  end

  // a store's scratchpad range is free once its last beat has been read
  always @(posedge clk) begin
    if (!rst_n) begin
      released_reg <= {ENTRIES{1'b0}};
    end else begin
      released_reg <= (released_reg | one_hot(st_read_done, read_id)) & ~one_hot(enter, free_id);
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (enter && (enter_port == p[2:0])) begin
        order_reg[{p[2:0], tail_reg[p][ID_W-1:0]}] <= free_id;
      end
    end
  end

  always @(posedge clk) begin
    if (enter) begin
      fence_reg[free_id]     <= cand_fence;
      rd0_en_reg[free_id]    <= cand_rd0_en;
      rd1_en_reg[free_id]    <= cand_rd1_en;
      wr_en_reg[free_id]     <= cand_wr_en;
      mem_en_reg[free_id]    <= cand_mem_en;
      mem_write_reg[free_id] <= cand_mem_write;
      rd0_lo_reg[free_id]    <= cand_rd0_lo;
      rd0_hi_reg[free_id]    <= cand_rd0_hi;
      rd1_lo_reg[free_id]    <= cand_rd1_lo;
      rd1_hi_reg[free_id]    <= cand_rd1_hi;
      wr_lo_reg[free_id]     <= cand_wr_lo;
      wr_hi_reg[free_id]     <= cand_wr_hi;
      mem_lo_reg[free_id]    <= cand_mem_lo;
      mem_hi_reg[free_id]    <= cand_mem_hi;
    end
  end

  // a reused entry is younger than every waiting step, so its column is
  // cleared as its row is written
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        wait_range_reg[e] <= {(ENTRIES - 1) {1'b0}};
        wait_done_reg[e]  <= {(ENTRIES - 1) {1'b0}};
      end
    end else if (enter) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (free_id == e[ID_W-1:0]) begin
          wait_range_reg[e] <= drop_self(range_hit, e);
          wait_done_reg[e]  <= drop_self(done_hit, e);
        end else begin
          wait_range_reg[e] <= drop_self(wait_range[e] & ~one_hot(1'b1, free_id), e);
          wait_done_reg[e]  <= drop_self(wait_done[e] & ~one_hot(1'b1, free_id), e);
        end
      end
    end
  end

  assign room = !(&valid_reg);
  assign enter_slot = free_id;
  assign empty = valid_reg == {ENTRIES{1'b0}};

  // weight halves
  reg     [                  1:0] half_state_reg [0:1];
  reg     [`SMN_SUB_BLOCKS_W-1:0] half_ok_reg    [0:1];
  reg     [`SMN_SUB_BLOCKS_W-1:0] half_blocks_reg[0:1];
  reg     [                  1:0] half_first_reg;
  reg     [                  7:0] mark_reg       [0:1];
  reg     [                  1:0] mark_valid_reg;
  reg                             ok_half_reg;
  reg     [                  7:0] issued_reg;
  reg     [                  7:0] loaded_reg;

  integer                         h;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      half_state_reg[0] <= HALF_EMPTY;
      half_state_reg[1] <= HALF_EMPTY;
      mark_valid_reg    <= 2'b00;
      ok_half_reg       <= 1'b0;
      issued_reg        <= 8'd0;
      loaded_reg        <= 8'd0;
    end else begin
      if (tc_fire) begin
        issued_reg <= issued_reg + 8'd1;
      end
      if (tc_loaded) begin
        loaded_reg <= loaded_reg + 8'd1;
      end

      // a half is released once the last command that reads it is loaded
      for (h = 0; h < 2; h = h + 1) begin
        if (mark_valid_reg[h] && (loaded_reg == mark_reg[h])
            && (half_state_reg[h] == HALF_DRAINING)) begin
          half_state_reg[h] <= HALF_EMPTY;
          mark_valid_reg[h] <= 1'b0;
        end
      end
      if (tc_fire && tc_release) begin
        mark_reg[tc_half]       <= issued_reg + 8'd1;
        mark_valid_reg[tc_half] <= 1'b1;
      end

      if (half_consume) begin
        half_state_reg[half_consume_half] <= HALF_DRAINING;
      end

      if (wt_block_ok) begin
        half_ok_reg[ok_half_reg] <= half_ok_reg[ok_half_reg] + 8'd1;
        if (half_ok_reg[ok_half_reg] + 8'd1 == half_blocks_reg[ok_half_reg]) begin
          ok_half_reg <= !ok_half_reg;
        end
      end

      if (half_load) begin
        half_state_reg[half_load_half]  <= HALF_LOADING;
        half_ok_reg[half_load_half]     <= 8'd0;
        half_blocks_reg[half_load_half] <= half_load_blocks;
        half_first_reg[half_load_half]  <= half_load_first;
      end
    end
  end

  assign half_empty[0] = half_state_reg[0] == HALF_EMPTY;
  assign half_empty[1] = half_state_reg[1] == HALF_EMPTY;
  assign half_ready[0] = half_state_reg[0] == HALF_LOADING;
  assign half_ready[1] = half_state_reg[1] == HALF_LOADING;
  assign half_ok0 = half_ok_reg[0];
  assign half_ok1 = half_ok_reg[1];
  assign halves_idle = half_empty == 2'b11;

  // the last block of a GEMM's first sub-stage has passed its check
  assign first_loaded = wt_block_ok && half_first_reg[ok_half_reg]
                      && (half_ok_reg[ok_half_reg] + 8'd1 == half_blocks_reg[ok_half_reg]);

endmodule
