`include "smn_defs.vh"

module smn_scoreboard_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        enter,
    input logic [                 2:0] enter_port,
    input logic                        cand_rd0_en,
    input logic [`SMN_SPAD_LINE_W-1:0] cand_rd0_lo,
    input logic [`SMN_SPAD_LINE_W-1:0] cand_rd0_hi,
    input logic                        cand_rd1_en,
    input logic [`SMN_SPAD_LINE_W-1:0] cand_rd1_lo,
    input logic [`SMN_SPAD_LINE_W-1:0] cand_rd1_hi,
    input logic                        cand_wr_en,
    input logic [`SMN_SPAD_LINE_W-1:0] cand_wr_lo,
    input logic [`SMN_SPAD_LINE_W-1:0] cand_wr_hi,
    input logic                        cand_mem_en,
    input logic                        cand_mem_write,
    input logic [ `SMN_MEM_LINE_W-1:0] cand_mem_lo,
    input logic [ `SMN_MEM_LINE_W-1:0] cand_mem_hi,
    input logic                        room,
    input logic [                 2:0] enter_slot,
    input logic [                 5:0] start,
    input logic [                 5:0] head_go,
    input logic [                17:0] head_slot,
    input logic                        ld_done,
    input logic                        st_read_done,
    input logic                        st_done,
    input logic                        tile_done,
    input logic                        sx_done,
    input logic                        ln_done,
    input logic [                 7:0] range_hit,
    input logic [                 7:0] done_hit,
    input logic [                 7:0] wait_range    [8],
    input logic [                 7:0] wait_done     [8],
    input logic [                 7:0] blocked
);

  localparam ENTRIES = 8;
  localparam PORTS = 6;
  localparam PORT_ST = 1;
  localparam PORT_FENCE = 5;

  // the window kept apart from the design: each step's port, ranges, age
  // and the older steps it conflicts with
  logic [ENTRIES-1:0] valid_reg;
  logic [ENTRIES-1:0] started_reg;
  logic [ENTRIES-1:0] read_reg;
  logic [2:0] port_reg[ENTRIES];
  logic [4:0] en_reg[ENTRIES];
  logic [35:0] range_reg[ENTRIES][8];
  logic [ENTRIES-1:0] older_reg[ENTRIES];
  logic [ENTRIES-1:0] range_dep_reg[ENTRIES];
  logic [ENTRIES-1:0] done_dep_reg[ENTRIES];

  wire [4:0] done = {ln_done, sx_done, tile_done, st_done, ld_done};
  wire [4:0] cand_en = {cand_mem_write, cand_mem_en, cand_wr_en, cand_rd1_en, cand_rd0_en};
  logic [35:0] cand_range[8];
  assign cand_range = '{
          {20'd0, cand_rd0_lo},
          {20'd0, cand_rd0_hi},
          {20'd0, cand_rd1_lo},
          {20'd0, cand_rd1_hi},
          {20'd0, cand_wr_lo},
          {20'd0, cand_wr_hi},
          cand_mem_lo,
          cand_mem_hi
      };

  function automatic logic meets(input logic [35:0] a_lo, input logic [35:0] a_hi,
                                 input logic [35:0] b_lo, input logic [35:0] b_hi);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  // oldest step of a port that has not started, not been read, not completed
  logic [ENTRIES-1:0] unstarted_head[PORTS];
  logic [ENTRIES-1:0] done_head[PORTS];
  logic [ENTRIES-1:0] read_head;
  logic [PORTS-1:0] unstarted_any;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      unstarted_head[port] = '0;
      done_head[port] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        logic unstarted_older;
        logic open_older;
        unstarted_older = 1'b0;
        open_older = 1'b0;
        for (int o = 0; o < ENTRIES; o++) begin
          if (valid_reg[o] && older_reg[e][o] && port_reg[o] == 3'(port)) begin
            if (!started_reg[o]) unstarted_older = 1'b1;
            open_older = 1'b1;
          end
        end
        unstarted_head[port][e] = valid_reg[e] && port_reg[e] == 3'(port) && !started_reg[e] &&
            !unstarted_older;
        done_head[port][e] = valid_reg[e] && port_reg[e] == 3'(port) && started_reg[e] &&
            !open_older;
      end
      unstarted_any[port] = |unstarted_head[port];
    end
    read_head = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      logic unread_older;
      unread_older = 1'b0;
      for (int o = 0; o < ENTRIES; o++) begin
        if (valid_reg[o] && older_reg[e][o] && port_reg[o] == 3'(PORT_ST) && !read_reg[o]) begin
          unread_older = 1'b1;
        end
      end
      read_head[e] = valid_reg[e] && port_reg[e] == 3'(PORT_ST) && started_reg[e] &&
          !read_reg[e] && !unread_older;
    end
  end

  // steps leaving the window this cycle
  logic [ENTRIES-1:0] leaving;
  always_comb begin
    leaving = '0;
    for (int port = 0; port < PORT_FENCE; port++) begin
      if (done[port]) leaving = leaving | done_head[port];
    end
    if (start[PORT_FENCE]) leaving[head_slot[3*PORT_FENCE+:3]] = 1'b1;
  end

  // conflicts of the entering step with every step in the window
  logic [ENTRIES-1:0] range_conflict;
  logic [ENTRIES-1:0] done_conflict;
  always_comb begin
    for (int o = 0; o < ENTRIES; o++) begin
      logic read_after_write;
      logic write_after_read;
      logic write_after_write;
      logic memory_order;
      read_after_write = en_reg[o][2] &&
          ((cand_en[0] && meets(cand_range[0], cand_range[1], range_reg[o][4], range_reg[o][5])) ||
           (cand_en[1] && meets(cand_range[2], cand_range[3], range_reg[o][4], range_reg[o][5])));
      write_after_read = cand_en[2] &&
          ((en_reg[o][0] &&
            meets(cand_range[4], cand_range[5], range_reg[o][0], range_reg[o][1])) ||
           (en_reg[o][1] && meets(cand_range[4], cand_range[5], range_reg[o][2], range_reg[o][3])));
      write_after_write = cand_en[2] && en_reg[o][2] &&
          meets(cand_range[4], cand_range[5], range_reg[o][4], range_reg[o][5]);
      memory_order = cand_en[3] && en_reg[o][3] && (cand_en[4] || en_reg[o][4]) &&
          meets(cand_range[6], cand_range[7], range_reg[o][6], range_reg[o][7]);
      range_conflict[o] = read_after_write || write_after_read || write_after_write;
      done_conflict[o] = memory_order || port_reg[o] == 3'(PORT_FENCE) ||
          enter_port == 3'(PORT_FENCE);
    end
  end

  wire [ENTRIES-1:0] staying = valid_reg & ~leaving;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= '0;
    end else begin
      valid_reg <= staying | (enter ? (ENTRIES'(1) << enter_slot) : '0);
      for (int port = 0; port < PORTS; port++) begin
        if (start[port]) started_reg[head_slot[3*port+:3]] <= 1'b1;
      end
      if (st_read_done) read_reg <= read_reg | read_head;
      if (enter) begin
        // a reused slot is younger than every step in the window
        for (int e = 0; e < ENTRIES; e++) begin
          older_reg[e][enter_slot] <= 1'b0;
          range_dep_reg[e][enter_slot] <= 1'b0;
          done_dep_reg[e][enter_slot] <= 1'b0;
        end
        started_reg[enter_slot] <= 1'b0;
        read_reg[enter_slot] <= 1'b0;
        port_reg[enter_slot] <= enter_port;
        en_reg[enter_slot] <= cand_en;
        range_reg[enter_slot] <= cand_range;
        older_reg[enter_slot] <= staying;
        range_dep_reg[enter_slot] <= staying & range_conflict;
        done_dep_reg[enter_slot] <= staying & done_conflict;
      end
    end
  end

  // the entering step's port picks the order queue it joins
  a_enter_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> enter_port < 3'(PORTS));

  a_window_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear) enter |-> !valid_reg[enter_slot]);

  a_window_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) room == (valid_reg != '1));

  a_window_conflict_recorded :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      enter |-> (range_conflict & valid_reg & ~read_reg) == (range_hit & valid_reg) &&
      (done_conflict & valid_reg) == (done_hit & valid_reg));

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [ENTRIES-1:0] waits_on = wait_range[entry] | wait_done[entry];

      // a step waits only on older steps, so the waits form no cycle
      a_window_waits_on_older :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          valid_reg[entry] |-> (waits_on & valid_reg & ~older_reg[entry]) == '0);

      a_window_oldest_unblocked :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          valid_reg[entry] && (older_reg[entry] & valid_reg) == '0 |-> !blocked[entry]);
    end
  endgenerate

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [2:0] slot = head_slot[3*port+:3];

      // steps of a port start in program order
      a_window_head_in_order :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          unstarted_any[port] |-> unstarted_head[port][slot]);

      // no step starts while an older step it conflicts with holds it back
      a_window_no_conflict :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          start[port] |-> ((done_dep_reg[slot] & valid_reg) == '0) &&
          ((range_dep_reg[slot] & valid_reg & ~read_reg) == '0));

      // the oldest step never waits
      a_window_oldest_goes :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          unstarted_any[port] && (older_reg[slot] & valid_reg) == '0 |-> head_go[port]);
    end
  endgenerate

endmodule

bind smn_scoreboard smn_scoreboard_chk u_scoreboard_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .enter         (enter),
    .enter_port    (enter_port),
    .cand_rd0_en   (cand_rd0_en),
    .cand_rd0_lo   (cand_rd0_lo),
    .cand_rd0_hi   (cand_rd0_hi),
    .cand_rd1_en   (cand_rd1_en),
    .cand_rd1_lo   (cand_rd1_lo),
    .cand_rd1_hi   (cand_rd1_hi),
    .cand_wr_en    (cand_wr_en),
    .cand_wr_lo    (cand_wr_lo),
    .cand_wr_hi    (cand_wr_hi),
    .cand_mem_en   (cand_mem_en),
    .cand_mem_write(cand_mem_write),
    .cand_mem_lo   ({1'b0, cand_mem_lo}),
    .cand_mem_hi   (cand_mem_hi),
    .room          (room),
    .enter_slot    (enter_slot),
    .start         (start),
    .head_go       (head_go),
    .head_slot     (head_slot),
    .ld_done       (ld_done),
    .st_read_done  (st_read_done),
    .st_done       (st_done),
    .tile_done     (tile_done),
    .sx_done       (sx_done),
    .ln_done       (ln_done),
    .range_hit     (range_hit),
    .done_hit      (done_hit),
    .wait_range    (wait_range),
    .wait_done     (wait_done),
    .blocked       (blocked)
);
