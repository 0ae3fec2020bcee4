`include "smn_defs.vh"

module m26_miter (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         clear,
    input wire                         enter,
    input wire [                  2:0] enter_port,
    input wire                         cand_rd0_en,
    input wire [ `SMN_SPAD_LINE_W-1:0] cand_rd0_lo,
    input wire [ `SMN_SPAD_LINE_W-1:0] cand_rd0_hi,
    input wire                         cand_rd1_en,
    input wire [ `SMN_SPAD_LINE_W-1:0] cand_rd1_lo,
    input wire [ `SMN_SPAD_LINE_W-1:0] cand_rd1_hi,
    input wire                         cand_wr_en,
    input wire [ `SMN_SPAD_LINE_W-1:0] cand_wr_lo,
    input wire [ `SMN_SPAD_LINE_W-1:0] cand_wr_hi,
    input wire                         cand_mem_en,
    input wire                         cand_mem_write,
    input wire [    `SMN_MEM_LO_W-1:0] cand_mem_lo,
    input wire [  `SMN_MEM_LINE_W-1:0] cand_mem_hi,
    input wire [                  5:0] start,
    input wire                         ld_done,
    input wire                         st_read_done,
    input wire                         st_done,
    input wire                         tile_done,
    input wire                         sx_done,
    input wire                         ln_done,
    input wire                         half_load,
    input wire                         half_load_half,
    input wire [`SMN_SUB_BLOCKS_W-1:0] half_load_blocks,
    input wire                         half_load_first,
    input wire                         wt_block_ok,
    input wire                         half_consume,
    input wire                         half_consume_half,
    input wire                         tc_fire,
    input wire                         tc_release,
    input wire                         tc_half,
    input wire                         tc_loaded
);

  localparam [2:0] PORT_FENCE = 3'd5;

  // 32-byte lines of the two weight halves, which no step writes
  localparam [15:0] WEIGHT_LINES = 16'h2000;

  localparam OUT_W = 1 + 3 + 1 + 6 + 18 + 2 + 2 + 2 * `SMN_SUB_BLOCKS_W + 1 + 1;

  wire [OUT_W-1:0] original_out;
  wire [OUT_W-1:0] mutant_out;

  smn_scoreboard u_original (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .enter            (enter),
      .enter_port       (enter_port),
      .cand_rd0_en      (cand_rd0_en),
      .cand_rd0_lo      (cand_rd0_lo),
      .cand_rd0_hi      (cand_rd0_hi),
      .cand_rd1_en      (cand_rd1_en),
      .cand_rd1_lo      (cand_rd1_lo),
      .cand_rd1_hi      (cand_rd1_hi),
      .cand_wr_en       (cand_wr_en),
      .cand_wr_lo       (cand_wr_lo),
      .cand_wr_hi       (cand_wr_hi),
      .cand_mem_en      (cand_mem_en),
      .cand_mem_write   (cand_mem_write),
      .cand_mem_lo      (cand_mem_lo),
      .cand_mem_hi      (cand_mem_hi),
      .room             (original_out[0]),
      .enter_slot       (original_out[3:1]),
      .empty            (original_out[4]),
      .start            (start),
      .head_go          (original_out[10:5]),
      .head_slot        (original_out[28:11]),
      .ld_done          (ld_done),
      .st_read_done     (st_read_done),
      .st_done          (st_done),
      .tile_done        (tile_done),
      .sx_done          (sx_done),
      .ln_done          (ln_done),
      .half_load        (half_load),
      .half_load_half   (half_load_half),
      .half_load_blocks (half_load_blocks),
      .half_load_first  (half_load_first),
      .wt_block_ok      (wt_block_ok),
      .half_consume     (half_consume),
      .half_consume_half(half_consume_half),
      .tc_fire          (tc_fire),
      .tc_release       (tc_release),
      .tc_half          (tc_half),
      .tc_loaded        (tc_loaded),
      .half_empty       (original_out[30:29]),
      .half_ready       (original_out[32:31]),
      .half_ok0         (original_out[40:33]),
      .half_ok1         (original_out[48:41]),
      .halves_idle      (original_out[49]),
      .first_loaded     (original_out[50])
  );

  smn_scoreboard_m26 u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .enter            (enter),
      .enter_port       (enter_port),
      .cand_rd0_en      (cand_rd0_en),
      .cand_rd0_lo      (cand_rd0_lo),
      .cand_rd0_hi      (cand_rd0_hi),
      .cand_rd1_en      (cand_rd1_en),
      .cand_rd1_lo      (cand_rd1_lo),
      .cand_rd1_hi      (cand_rd1_hi),
      .cand_wr_en       (cand_wr_en),
      .cand_wr_lo       (cand_wr_lo),
      .cand_wr_hi       (cand_wr_hi),
      .cand_mem_en      (cand_mem_en),
      .cand_mem_write   (cand_mem_write),
      .cand_mem_lo      (cand_mem_lo),
      .cand_mem_hi      (cand_mem_hi),
      .room             (mutant_out[0]),
      .enter_slot       (mutant_out[3:1]),
      .empty            (mutant_out[4]),
      .start            (start),
      .head_go          (mutant_out[10:5]),
      .head_slot        (mutant_out[28:11]),
      .ld_done          (ld_done),
      .st_read_done     (st_read_done),
      .st_done          (st_done),
      .tile_done        (tile_done),
      .sx_done          (sx_done),
      .ln_done          (ln_done),
      .half_load        (half_load),
      .half_load_half   (half_load_half),
      .half_load_blocks (half_load_blocks),
      .half_load_first  (half_load_first),
      .wt_block_ok      (wt_block_ok),
      .half_consume     (half_consume),
      .half_consume_half(half_consume_half),
      .tc_fire          (tc_fire),
      .tc_release       (tc_release),
      .tc_half          (tc_half),
      .tc_loaded        (tc_loaded),
      .half_empty       (mutant_out[30:29]),
      .half_ready       (mutant_out[32:31]),
      .half_ok0         (mutant_out[40:33]),
      .half_ok1         (mutant_out[48:41]),
      .halves_idle      (mutant_out[49]),
      .first_loaded     (mutant_out[50])
  );

  // reset in the first cycle
  reg first_reg = 1'b1;
  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  // steps as the decode emits them: every write range lies above the weight
  // halves, and of the steps with no first read, a LOAD reads the range it
  // writes and a LOAD_PARAM names an empty range at its offset in weight half 0
  always @(*) begin
    assume (enter_port <= PORT_FENCE);
    if (enter && cand_wr_en) begin
      assume (cand_wr_lo >= WEIGHT_LINES);
    end
    if (enter && !cand_rd0_en && (enter_port != PORT_FENCE)) begin
      assume ((cand_wr_en && (cand_rd0_lo == cand_wr_lo) && (cand_rd0_hi == cand_wr_hi)) ||
              ((cand_rd0_lo == cand_rd0_hi) && (cand_rd0_hi <= WEIGHT_LINES)));
    end
  end

  always @(*) begin
    assert (original_out == mutant_out);
  end

  // induction invariants: the copies differ only in the first read enables
  // and the range waits, and a range wait that only the mutant holds is
  // covered by a wait for completion, which blocks whenever it would
  localparam ENTRIES = 8;
  localparam PORTS = 6;

  integer entry;
  integer other;
  integer port;
  always @(*) begin
    assert (u_original.valid_reg == u_mutant.valid_reg);
    assert (u_original.released_reg == u_mutant.released_reg);
    assert (u_original.fence_reg == u_mutant.fence_reg);
    assert (u_original.rd1_en_reg == u_mutant.rd1_en_reg);
    assert (u_original.wr_en_reg == u_mutant.wr_en_reg);
    assert (u_original.mem_en_reg == u_mutant.mem_en_reg);
    assert (u_original.mem_write_reg == u_mutant.mem_write_reg);
    assert (u_original.read_ptr_reg == u_mutant.read_ptr_reg);
    assert ((u_original.valid_reg & ~u_mutant.rd0_en_reg) == 8'd0);
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      assert (u_original.rd0_lo_reg[entry] == u_mutant.rd0_lo_reg[entry]);
      assert (u_original.rd0_hi_reg[entry] == u_mutant.rd0_hi_reg[entry]);
      assert (u_original.rd1_lo_reg[entry] == u_mutant.rd1_lo_reg[entry]);
      assert (u_original.rd1_hi_reg[entry] == u_mutant.rd1_hi_reg[entry]);
      assert (u_original.wr_lo_reg[entry] == u_mutant.wr_lo_reg[entry]);
      assert (u_original.wr_hi_reg[entry] == u_mutant.wr_hi_reg[entry]);
      assert (u_original.mem_lo_reg[entry] == u_mutant.mem_lo_reg[entry]);
      assert (u_original.mem_hi_reg[entry] == u_mutant.mem_hi_reg[entry]);
      assert (u_original.wait_done_reg[entry] == u_mutant.wait_done_reg[entry]);
      assert ((u_original.wait_range_reg[entry] & ~u_mutant.wait_range_reg[entry]) == 7'd0);
      assert ((u_mutant.wait_range_reg[entry] & ~u_original.wait_range_reg[entry] &
               ~u_original.wait_done_reg[entry]) == 7'd0);
      if (u_original.valid_reg[entry] && !u_original.fence_reg[entry] &&
          !u_original.rd0_en_reg[entry]) begin
        assert ((u_original.wr_en_reg[entry] &&
                 (u_original.rd0_lo_reg[entry] == u_original.wr_lo_reg[entry]) &&
                 (u_original.rd0_hi_reg[entry] == u_original.wr_hi_reg[entry])) ||
                ((u_original.rd0_lo_reg[entry] == u_original.rd0_hi_reg[entry]) &&
                 (u_original.rd0_hi_reg[entry] <= WEIGHT_LINES)));
      end
    end
    for (other = 0; other < PORTS * ENTRIES; other = other + 1) begin
      assert (u_original.order_reg[other] == u_mutant.order_reg[other]);
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      assert (u_original.tail_reg[port] == u_mutant.tail_reg[port]);
      assert (u_original.start_ptr_reg[port] == u_mutant.start_ptr_reg[port]);
    end
    for (port = 0; port < PORTS - 1; port = port + 1) begin
      assert (u_original.done_ptr_reg[port] == u_mutant.done_ptr_reg[port]);
    end
    for (other = 0; other < 2; other = other + 1) begin
      assert (u_original.half_state_reg[other] == u_mutant.half_state_reg[other]);
      assert (u_original.half_ok_reg[other] == u_mutant.half_ok_reg[other]);
      assert (u_original.half_blocks_reg[other] == u_mutant.half_blocks_reg[other]);
      assert (u_original.mark_reg[other] == u_mutant.mark_reg[other]);
    end
    assert (u_original.half_first_reg == u_mutant.half_first_reg);
    assert (u_original.mark_valid_reg == u_mutant.mark_valid_reg);
    assert (u_original.ok_half_reg == u_mutant.ok_half_reg);
    assert (u_original.issued_reg == u_mutant.issued_reg);
    assert (u_original.loaded_reg == u_mutant.loaded_reg);
  end

endmodule
