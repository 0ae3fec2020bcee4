module smn_scoreboard_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       enter,
    input logic [2:0] enter_port,
    input logic [4:0] cand_en,
    input logic [2:0] cand_rd0_lo,
    input logic [2:0] cand_rd0_hi,
    input logic [2:0] cand_rd1_lo,
    input logic [2:0] cand_rd1_hi,
    input logic [2:0] cand_wr_lo,
    input logic [2:0] cand_wr_hi,
    input logic [2:0] cand_mem_lo,
    input logic [2:0] cand_mem_hi,
    input logic [5:0] start,
    input logic [4:0] done,
    input logic       st_read_done
);

  localparam ENTRIES = 8;
  localparam PORTS = 6;
  localparam PORT_ST = 1;
  localparam PORT_FENCE = 5;

  logic        room;
  logic [ 2:0] enter_slot;
  logic        empty;
  logic [ 5:0] head_go;
  logic [17:0] head_slot;

  // ranges of three bits, widened to the design's fields
  smn_scoreboard dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .enter            (enter),
      .enter_port       (enter_port),
      .cand_rd0_en      (cand_en[0]),
      .cand_rd0_lo      ({13'd0, cand_rd0_lo}),
      .cand_rd0_hi      ({13'd0, cand_rd0_hi}),
      .cand_rd1_en      (cand_en[1]),
      .cand_rd1_lo      ({13'd0, cand_rd1_lo}),
      .cand_rd1_hi      ({13'd0, cand_rd1_hi}),
      .cand_wr_en       (cand_en[2]),
      .cand_wr_lo       ({13'd0, cand_wr_lo}),
      .cand_wr_hi       ({13'd0, cand_wr_hi}),
      .cand_mem_en      (cand_en[3]),
      .cand_mem_write   (cand_en[4]),
      .cand_mem_lo      ({32'd0, cand_mem_lo}),
      .cand_mem_hi      ({33'd0, cand_mem_hi}),
      .room             (room),
      .enter_slot       (enter_slot),
      .empty            (empty),
      .start            (start),
      .head_go          (head_go),
      .head_slot        (head_slot),
      .ld_done          (done[0]),
      .st_read_done     (st_read_done),
      .st_done          (done[1]),
      .tile_done        (done[2]),
      .sx_done          (done[3]),
      .ln_done          (done[4]),
      .half_load        (1'b0),
      .half_load_half   (1'b0),
      .half_load_blocks (8'd0),
      .half_load_first  (1'b0),
      .wt_block_ok      (1'b0),
      .half_consume     (1'b0),
      .half_consume_half(1'b0),
      .tc_fire          (1'b0),
      .tc_release       (1'b0),
      .tc_half          (1'b0),
      .tc_loaded        (1'b0),
      .half_empty       (),
      .half_ready       (),
      .half_ok0         (),
      .half_ok1         (),
      .halves_idle      (),
      .first_loaded     ()
  );

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // steps started, read and completed on each port
  logic [3:0] started_reg  [PORTS];
  logic [3:0] read_reg;
  logic [3:0] completed_reg[PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int port = 0; port < PORTS; port++) begin
        started_reg[port]   <= '0;
        completed_reg[port] <= '0;
      end
      read_reg <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (start[port]) started_reg[port] <= started_reg[port] + 1'b1;
        if (port < PORT_FENCE && done[port]) completed_reg[port] <= completed_reg[port] + 1'b1;
      end
      if (st_read_done) read_reg <= read_reg + 1'b1;
    end
  end

  // the command processor starts only a step that may go, and units complete
  // only steps they took, in order; a store is read before it completes
  always_ff @(posedge clk) begin
    if (enter) assume (room && enter_port < PORTS);
    for (int port = 0; port < PORTS; port++) begin
      if (start[port]) assume (head_go[port]);
    end
    for (int port = 0; port < PORT_FENCE; port++) begin
      if (done[port]) assume (completed_reg[port] != started_reg[port]);
    end
    if (st_read_done) assume (read_reg != started_reg[PORT_ST]);
    if (done[PORT_ST]) assume (completed_reg[PORT_ST] != read_reg);
  end

  // age of the steps in the window, and each step's ranges as it entered
  logic [ENTRIES-1:0] older_reg[ENTRIES];
  logic [        4:0] en_reg   [ENTRIES];
  logic [        2:0] range_reg[ENTRIES] [8];
  logic [        2:0] port_reg [ENTRIES];

  function automatic logic meets(input logic [2:0] a_lo, input logic [2:0] a_hi,
                                 input logic [2:0] b_lo, input logic [2:0] b_hi);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  logic [2:0] cand_range[8];
  assign cand_range = '{
          cand_rd0_lo,
          cand_rd0_hi,
          cand_rd1_lo,
          cand_rd1_hi,
          cand_wr_lo,
          cand_wr_hi,
          cand_mem_lo,
          cand_mem_hi
      };

  wire [ENTRIES-1:0] present = dut.valid_reg;

  always_ff @(posedge clk) begin
    if (enter) begin
      // a reused slot is younger than every step in the window
      for (int e = 0; e < ENTRIES; e++) older_reg[e][enter_slot] <= 1'b0;
      older_reg[enter_slot] <= present;
      en_reg[enter_slot] <= cand_en;
      range_reg[enter_slot] <= cand_range;
      port_reg[enter_slot] <= enter_port;
    end
  end

  // conflicts of the entering step by the table of the step window
  logic [ENTRIES-1:0] range_conflict;
  logic [ENTRIES-1:0] done_conflict;
  always_comb begin
    for (int o = 0; o < ENTRIES; o++) begin
      logic read_after_write;
      logic write_after_read;
      logic write_after_write;
      logic memory_order;
      read_after_write = en_reg[o][2] &&
          ((cand_en[0] && meets(cand_rd0_lo, cand_rd0_hi, range_reg[o][4], range_reg[o][5])) ||
           (cand_en[1] && meets(cand_rd1_lo, cand_rd1_hi, range_reg[o][4], range_reg[o][5])));
      write_after_read = cand_en[2] &&
          ((en_reg[o][0] && meets(cand_wr_lo, cand_wr_hi, range_reg[o][0], range_reg[o][1])) ||
           (en_reg[o][1] && meets(cand_wr_lo, cand_wr_hi, range_reg[o][2], range_reg[o][3])));
      write_after_write = cand_en[2] && en_reg[o][2] &&
          meets(cand_wr_lo, cand_wr_hi, range_reg[o][4], range_reg[o][5]);
      memory_order = cand_en[3] && en_reg[o][3] && (cand_en[4] || en_reg[o][4]) &&
          meets(cand_mem_lo, cand_mem_hi, range_reg[o][6], range_reg[o][7]);
      range_conflict[o] = read_after_write || write_after_read || write_after_write;
      done_conflict[o] = memory_order || port_reg[o] == PORT_FENCE || enter_port == PORT_FENCE;
    end
  end

  // checks
  always_ff @(posedge clk) begin
    if (!init_reg && rst_n && !clear) begin
      a_free_slot : assert (!enter || !present[enter_slot]);

      // every older step the entering one conflicts with is recorded, but a
      // store whose range has been read holds back no range
      a_conflict_recorded :
      assert (!enter ||
          (((range_conflict & present & ~dut.released_reg) == (dut.range_hit & present)) &&
           ((done_conflict & present) == (dut.done_hit & present))));
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [ENTRIES-1:0] waits_on = dut.wait_range[entry] | dut.wait_done[entry];
      wire oldest = (older_reg[entry] & present) == '0;

      always_ff @(posedge clk) begin
        if (!init_reg && rst_n && present[entry]) begin
          // a step waits only on older steps, so the waits form no cycle
          a_waits_on_older : assert ((waits_on & present & ~older_reg[entry]) == '0);

          // the oldest step never waits
          a_oldest_goes : assert (!oldest || !dut.blocked[entry]);
        end
      end
    end
  endgenerate

endmodule
