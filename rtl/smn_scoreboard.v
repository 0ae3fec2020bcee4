module smn_scoreboard (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        cand_valid,
    input  wire        cand_take,
    input  wire        cand_rd0_en,
    input  wire [15:0] cand_rd0_lo,
    input  wire [15:0] cand_rd0_hi,
    input  wire        cand_rd1_en,
    input  wire [15:0] cand_rd1_lo,
    input  wire [15:0] cand_rd1_hi,
    input  wire        cand_wr_en,
    input  wire [15:0] cand_wr_lo,
    input  wire [15:0] cand_wr_hi,
    input  wire        cand_mem_en,
    input  wire        cand_mem_write,
    input  wire [35:0] cand_mem_lo,
    input  wire [35:0] cand_mem_hi,
    input  wire        alloc,
    input  wire [ 2:0] alloc_class,
    input  wire        ld_done,
    input  wire        st_done,
    input  wire        gemm_done,
    input  wire        sx_done,
    input  wire        ln_done,
    output wire        go,
    output wire        empty,
    input  wire        half_load,
    input  wire        half_load_half,
    input  wire [ 7:0] half_load_blocks,
    input  wire        wt_block_ok,
    input  wire        half_consume,
    input  wire        half_consume_half,
    input  wire        tc_fire,
    input  wire        tc_release,
    input  wire        tc_half,
    input  wire        tc_loaded,
    output wire [ 1:0] half_empty,
    output wire [ 1:0] half_ready,
    output wire [ 7:0] half_ok0,
    output wire [ 7:0] half_ok1,
    output wire        halves_idle,
    input  wire        pass_start,
    input  wire        pass_start_bank,
    input  wire        pass_end,
    input  wire        pass_end_bank,
    output wire [ 1:0] bank_busy
);

  localparam ENTRIES = 8;
  localparam ID_W = 3;
  localparam CLASSES = 5;

  localparam HALF_EMPTY = 2'd0;
  localparam HALF_LOADING = 2'd1;
  localparam HALF_DRAINING = 2'd2;

  // range table
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] rd0_en_reg;
  reg [ENTRIES-1:0] rd1_en_reg;
  reg [ENTRIES-1:0] wr_en_reg;
  reg [ENTRIES-1:0] mem_en_reg;
  reg [ENTRIES-1:0] mem_write_reg;
  reg [       15:0] rd0_lo_reg      [0:ENTRIES-1];
  reg [       15:0] rd0_hi_reg      [0:ENTRIES-1];
  reg [       15:0] rd1_lo_reg      [0:ENTRIES-1];
  reg [       15:0] rd1_hi_reg      [0:ENTRIES-1];
  reg [       15:0] wr_lo_reg       [0:ENTRIES-1];
  reg [       15:0] wr_hi_reg       [0:ENTRIES-1];
  reg [       35:0] mem_lo_reg      [0:ENTRIES-1];
  reg [       35:0] mem_hi_reg      [0:ENTRIES-1];

  reg               conflict_reg;
  reg               free_reg;
  reg               check_valid_reg;

  // ranges are half-open, so touching ranges do not conflict
  function automatic spad_overlap;
    input [15:0] a_lo;
    input [15:0] a_hi;
    input [15:0] b_lo;
    input [15:0] b_hi;
    begin
      spad_overlap = (a_lo < b_hi) && (b_lo < a_hi);
    end
  endfunction

  function automatic mem_overlap;
    input [35:0] a_lo;
    input [35:0] a_hi;
    input [35:0] b_lo;
    input [35:0] b_hi;
    begin
      mem_overlap = (a_lo < b_hi) && (b_lo < a_hi);
    end
  endfunction

  // every entry is compared at once
  reg     [ENTRIES-1:0] hit;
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
      hit[e] = valid_reg[e]
             && (read_after_write || write_after_read || write_after_write || memory_order);
    end
  end

  function automatic [ENTRIES-1:0] retire_mask;
    input done;
    input [ID_W-1:0] id;
    begin
      retire_mask = done ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << id) : {ENTRIES{1'b0}};
    end
  endfunction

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

  // completion order per class: load, store, tile, softmax, layer norm
  reg [ID_W-1:0] order_reg[0:CLASSES*ENTRIES-1];
  reg [ID_W-1:0] head_reg[0:CLASSES-1];
  reg [ID_W-1:0] tail_reg[0:CLASSES-1];
  wire [CLASSES-1:0] class_done = {ln_done, sx_done, gemm_done, st_done, ld_done};

  // the check is registered, so a new candidate waits one cycle for it.
  // Entries that retire in this cycle are left out of it, so a step held
  // back by one is dispatched in the cycle after that completion.
  reg [ID_W-1:0] retire_id[0:CLASSES-1];
  reg [ENTRIES-1:0] retiring;
  integer c;
  always @(*) begin
    retiring = {ENTRIES{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      retire_id[c] = order_reg[{c[2:0], head_reg[c]}];
      retiring     = retiring | retire_mask(class_done[c], retire_id[c]);
    end
  end
  wire [ENTRIES-1:0] staying = valid_reg & ~retiring;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      check_valid_reg <= 1'b0;
      conflict_reg    <= 1'b1;
      free_reg        <= 1'b0;
    end else begin
      check_valid_reg <= cand_valid && !cand_take;
      conflict_reg    <= |(hit & ~retiring);
      free_reg        <= !(&staying);
    end
  end

  assign go = check_valid_reg && !conflict_reg && free_reg;
  assign empty = valid_reg == {ENTRIES{1'b0}};

  // allocate and retire
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {ENTRIES{1'b0}};
      for (c = 0; c < CLASSES; c = c + 1) begin
        head_reg[c] <= {ID_W{1'b0}};
        tail_reg[c] <= {ID_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        if (class_done[c]) begin
          valid_reg[retire_id[c]] <= 1'b0;
          head_reg[c]             <= head_reg[c] + 1'b1;
        end
      end
      if (alloc) begin
        valid_reg[free_id] <= 1'b1;
        for (c = 0; c < CLASSES; c = c + 1) begin
          if (alloc_class == c[2:0]) begin
            tail_reg[c] <= tail_reg[c] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      order_reg[{alloc_class, tail_reg[alloc_class]}] <= free_id;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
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

  // weight halves
  reg     [1:0] half_state_reg [0:1];
  reg     [7:0] half_ok_reg    [0:1];
  reg     [7:0] half_blocks_reg[0:1];
  reg     [7:0] mark_reg       [0:1];
  reg     [1:0] mark_valid_reg;
  reg           ok_half_reg;
  reg     [7:0] issued_reg;
  reg     [7:0] loaded_reg;

  integer       h;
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

  // partial-sum bank mirror, passes started and not yet drained
  reg [1:0] bank_count_reg[0:1];
  integer b;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bank_count_reg[0] <= 2'd0;
      bank_count_reg[1] <= 2'd0;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        bank_count_reg[b] <= bank_count_reg[b]
                           + ((pass_start && pass_start_bank == b[0]) ? 2'd1 : 2'd0)
                           - ((pass_end && pass_end_bank == b[0]) ? 2'd1 : 2'd0);
      end
    end
  end

  assign bank_busy[0] = bank_count_reg[0] != 2'd0;
  assign bank_busy[1] = bank_count_reg[1] != 2'd0;

endmodule
