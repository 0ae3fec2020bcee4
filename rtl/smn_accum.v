`include "smn_defs.vh"

module smn_accum #(
    parameter NUM_PE = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // the port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire                         abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                         idle,
    input  wire                         ac_valid,
    input  wire                         ac_bank,
    input  wire [  `SMN_PSUM_ROW_W-1:0] ac_row,
    input  wire                         ac_first,
    input  wire                         ac_end,
    input  wire [NUM_PE*`SMN_ACC_W-1:0] ac_data,
    input  wire                         ac_bias_valid,
    input  wire                         ac_bias_bank,
    input  wire [NUM_PE*`SMN_ACC_W-1:0] ac_bias_data,
    output wire [                  1:0] bank_free,
    output wire [                  1:0] bank_full,
    input  wire                         rd_valid,
    input  wire                         rd_bank,
    input  wire [  `SMN_PSUM_ROW_W-1:0] rd_row,
    output wire [NUM_PE*`SMN_ACC_W-1:0] rd_data,
    output wire [NUM_PE*`SMN_ACC_W-1:0] rd_bias,
    input  wire                         release_valid,
    input  wire                         release_bank,
    output wire                         ev_valid,
    input  wire                         ev_ready,
    output wire [      `SMN_CODE_W-1:0] ev_code,
    output wire [      `SMN_UNIT_W-1:0] ev_unit,
    output wire [      `SMN_AXI_AW-1:0] ev_addr,
    output wire [                  1:0] ev_dropped
);

  localparam ACC_W = `SMN_ACC_W;
  localparam CELL_W = ACC_W + 1;
  localparam ROW_W = `SMN_PSUM_ROW_W;
  localparam ROWS = `SMN_PSUM_ROWS;
  localparam PSUM_W = NUM_PE * ACC_W;
  localparam RAM_W = NUM_PE * CELL_W;
  localparam COL_W = 8;
  localparam COL_INDEX_W = $clog2(NUM_PE);
  localparam EV_ADDR_W = 1 + ROW_W + COL_W;
  localparam EV_HELD_W = 1 + ROW_W + COL_INDEX_W;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_FILLING = 2'd1;
  localparam [1:0] ST_FULL = 2'd2;
  localparam [1:0] ST_DRAINING = 2'd3;

  // lowest set bit of a column mask
  function automatic [COL_INDEX_W-1:0] first_column;
    input [NUM_PE-1:0] mask;
    integer c;
    begin
      first_column = {COL_INDEX_W{1'b0}};
      for (c = NUM_PE - 1; c >= 0; c = c - 1) begin
        if (mask[c]) begin
          first_column = c[COL_INDEX_W-1:0];
        end
      end
    end
  endfunction

  genvar col;
  genvar bank;
  integer             b;

  // initialization sweep
  reg                 sweep_active_reg;
  reg     [ROW_W-1:0] sweep_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_active_reg <= 1'b1;
      sweep_row_reg    <= {ROW_W{1'b0}};
    end else if (sweep_active_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (sweep_row_reg == ROWS[ROW_W-1:0] - 1'b1) begin
        sweep_active_reg <= 1'b0;
      end
    end
  end

  // input stage
  reg              in_valid_reg;
  reg              in_bank_reg;
  reg [ ROW_W-1:0] in_row_reg;
  reg              in_first_reg;
  reg              in_end_reg;
  reg [PSUM_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= ac_valid && !abort && !sweep_active_reg;
    end
  end

  always @(posedge clk) begin
    in_bank_reg  <= ac_bank;
    in_row_reg   <= ac_row;
    in_first_reg <= ac_first;
    in_end_reg   <= ac_end;
    in_data_reg  <= ac_data;
  end

  wire                fill_rd_en = in_valid_reg && !in_first_reg;

  // hold stage, partial sums of the bank come back from its RAM
  // the RAM word is registered before the add because the macro output has
  // little time left in the cycle
  reg                 hold_valid_reg;
  reg                 hold_read_reg;
  reg                 hold_bank_reg;
  reg  [   ROW_W-1:0] hold_row_reg;
  reg                 hold_end_reg;
  reg  [  PSUM_W-1:0] hold_data_reg;

  // the old sums are taken from the bank that was read, and as zero for a
  // first row
  // every column has its own copy of the selects, which synthesis must keep
  // apart, so the add stage needs no choice and no select drives the row
  (* keep *)
  reg  [2*NUM_PE-1:0] hold_take_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_read_reg  <= 1'b0;
    end else begin
      hold_valid_reg <= in_valid_reg && !abort;
      hold_read_reg  <= fill_rd_en && !abort;
    end
  end

  always @(posedge clk) begin
    hold_bank_reg <= in_bank_reg;
    hold_row_reg  <= in_row_reg;
    hold_end_reg  <= in_end_reg;
    hold_data_reg <= in_data_reg;
    hold_take_reg <= {{NUM_PE{fill_rd_en && in_bank_reg}}, {NUM_PE{fill_rd_en && !in_bank_reg}}};
  end

  wire [ RAM_W-1:0] ram_rd_data[0:1];
  wire [PSUM_W-1:0] fill_data;
  wire [NUM_PE-1:0] fill_bad;

  generate
    for (col = 0; col < NUM_PE; col = col + 1) begin : g_check
      wire [CELL_W-1:0] cell0 = ram_rd_data[0][col*CELL_W+:CELL_W];
      wire [CELL_W-1:0] cell1 = ram_rd_data[1][col*CELL_W+:CELL_W];
      wire              take0 = hold_take_reg[col];
      wire              take1 = hold_take_reg[NUM_PE+col];
      wire [CELL_W-1:0] old_cell = (cell0 & {CELL_W{take0}}) | (cell1 & {CELL_W{take1}});

      assign fill_data[col*ACC_W+:ACC_W] = old_cell[ACC_W-1:0];
      assign fill_bad[col] = hold_read_reg && (^old_cell);
    end
  endgenerate

  // add stage
  reg              add_valid_reg;
  reg              add_bank_reg;
  reg [ ROW_W-1:0] add_row_reg;
  reg              add_end_reg;
  reg [PSUM_W-1:0] add_data_reg;
  reg [PSUM_W-1:0] add_old_reg;
  reg [NUM_PE-1:0] fill_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg <= 1'b0;
      fill_bad_reg  <= {NUM_PE{1'b0}};
    end else begin
      add_valid_reg <= hold_valid_reg && !abort;
      fill_bad_reg  <= fill_bad;
    end
  end

  always @(posedge clk) begin
    add_bank_reg <= hold_bank_reg;
    add_row_reg  <= hold_row_reg;
    add_end_reg  <= hold_end_reg;
    add_data_reg <= hold_data_reg;
    add_old_reg  <= fill_data;
  end

  wire [PSUM_W-1:0] fill_sum;

  generate
    for (col = 0; col < NUM_PE; col = col + 1) begin : g_add
      wire [ACC_W-1:0] old_value = add_old_reg[col*ACC_W+:ACC_W];
      wire [ACC_W-1:0] new_value = add_data_reg[col*ACC_W+:ACC_W];

      assign fill_sum[col*ACC_W+:ACC_W] = old_value + new_value;
    end
  endgenerate

  // write-back stage
  reg              wb_valid_reg;
  reg              wb_bank_reg;
  reg [ ROW_W-1:0] wb_row_reg;
  reg              wb_end_reg;
  reg [PSUM_W-1:0] wb_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= add_valid_reg && !abort;
    end
  end

  always @(posedge clk) begin
    wb_bank_reg <= add_bank_reg;
    wb_row_reg  <= add_row_reg;
    wb_end_reg  <= add_end_reg;
    wb_data_reg <= fill_sum;
  end

  wire             wb_write = wb_valid_reg && !abort;

  // the parity is formed after the register, because after the add it
  // missed the clock
  wire [RAM_W-1:0] wb_cells;

  generate
    for (col = 0; col < NUM_PE; col = col + 1) begin : g_parity
      wire [ACC_W-1:0] sum = wb_data_reg[col*ACC_W+:ACC_W];

      assign wb_cells[col*CELL_W+:CELL_W] = {^sum, sum};
    end
  endgenerate

  // drain read, data and biases two cycles after the request
  reg               drain_valid_reg;
  reg               drain_bank_reg;
  reg  [ ROW_W-1:0] drain_row_reg;
  reg               out_valid_reg;
  reg               out_bank_reg;
  reg  [ ROW_W-1:0] out_row_reg;
  reg  [PSUM_W-1:0] out_data_reg;
  reg  [PSUM_W-1:0] out_bias_reg;
  reg  [NUM_PE-1:0] drain_bad_reg;
  reg  [PSUM_W-1:0] bias_reg                                 [0:1];

  wire [ RAM_W-1:0] drain_word = ram_rd_data[drain_bank_reg];
  wire [PSUM_W-1:0] drain_data;
  wire [NUM_PE-1:0] drain_bad;

  generate
    for (col = 0; col < NUM_PE; col = col + 1) begin : g_strip
      assign drain_data[col*ACC_W+:ACC_W] = drain_word[col*CELL_W+:ACC_W];
      assign drain_bad[col] = drain_valid_reg && (^drain_word[col*CELL_W+:CELL_W]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_valid_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
      drain_bad_reg   <= {NUM_PE{1'b0}};
    end else begin
      drain_valid_reg <= rd_valid;
      out_valid_reg   <= drain_valid_reg;
      drain_bad_reg   <= drain_bad;
    end
  end

  always @(posedge clk) begin
    drain_bank_reg <= rd_bank;
    drain_row_reg  <= rd_row;
    out_bank_reg   <= drain_bank_reg;
    out_row_reg    <= drain_row_reg;
    out_data_reg   <= drain_data;
    out_bias_reg   <= bias_reg[drain_bank_reg];
  end

  assign rd_data = out_data_reg;
  assign rd_bias = out_bias_reg;

  // bias latch per bank
  always @(posedge clk) begin
    if (ac_bias_valid) begin
      bias_reg[ac_bias_bank] <= ac_bias_data;
    end
  end

  // bank RAMs
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire             fill_here = fill_rd_en && (in_bank_reg == bank);
      wire             rd_en = fill_here || (rd_valid && (rd_bank == bank));
      wire [ROW_W-1:0] rd_addr = fill_here ? in_row_reg : rd_row;
      wire             wr_en = sweep_active_reg || (wb_write && (wb_bank_reg == bank));
      wire [ROW_W-1:0] wr_addr = sweep_active_reg ? sweep_row_reg : wb_row_reg;
      wire [RAM_W-1:0] wr_data = sweep_active_reg ? {RAM_W{1'b0}} : wb_cells;

      smn_ram_1r1w #(
          .WIDTH(RAM_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(ram_rd_data[bank]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end
  endgenerate

  // bank states
  reg [1:0] state_reg[0:1];

  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (!rst_n || abort) begin
        state_reg[b] <= ST_FREE;
      end else begin
        case (state_reg[b])
          ST_FREE: begin
            if (ac_bias_valid && (ac_bias_bank == b[0])) begin
              state_reg[b] <= ST_FILLING;
            end
          end
          ST_FILLING: begin
            if (wb_write && wb_end_reg && (wb_bank_reg == b[0])) begin
              state_reg[b] <= ST_FULL;
            end
          end
          ST_FULL: begin
            if (release_valid && (release_bank == b[0])) begin
              state_reg[b] <= ST_FREE;
            end else if (rd_valid && (rd_bank == b[0])) begin
              state_reg[b] <= ST_DRAINING;
            end
          end
          default: begin
            if (release_valid && (release_bank == b[0])) begin
              state_reg[b] <= ST_FREE;
            end
          end
        endcase
      end
    end
  end

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_state
      assign bank_free[bank] = rst_n && !sweep_active_reg && (state_reg[bank] == ST_FREE);
      assign bank_full[bank] = rst_n && ((state_reg[bank] == ST_FULL) ||
                                         (state_reg[bank] == ST_DRAINING));
    end
  endgenerate

  // parity events
  // the fill read is reported ahead of the drain read and a second fault
  // waits in the held register; a fault that finds both registers full is
  // counted on ev_dropped, which fails the attempt like a reported fault
  wire                 fill_fault = |fill_bad_reg;
  wire                 drain_fault = |drain_bad_reg;
  wire [EV_HELD_W-1:0] fill_addr = {add_bank_reg, add_row_reg, first_column(fill_bad_reg)};
  wire [EV_HELD_W-1:0] drain_addr = {out_bank_reg, out_row_reg, first_column(drain_bad_reg)};

  reg                  ev_valid_reg;
  reg  [EV_HELD_W-1:0] ev_addr_reg;
  reg                  held_valid_reg;
  reg  [EV_HELD_W-1:0] held_addr_reg;
  reg  [          1:0] dropped_reg;

  wire                 ev_free = !ev_valid_reg || ev_ready;
  wire [          1:0] found = {1'b0, fill_fault} + {1'b0, drain_fault};
  wire [          1:0] room = {1'b0, ev_free} + {1'b0, !held_valid_reg || ev_free};
  wire [          1:0] backlog = {1'b0, held_valid_reg && ev_free};

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg   <= 1'b0;
      held_valid_reg <= 1'b0;
      dropped_reg    <= 2'd0;
    end else begin
      dropped_reg <= (found + backlog > room) ? found + backlog - room : 2'd0;
      if (ev_free) begin
        ev_valid_reg   <= held_valid_reg || fill_fault || drain_fault;
        held_valid_reg <= held_valid_reg ? (fill_fault || drain_fault) : (fill_fault && drain_fault);
      end else if (!held_valid_reg) begin
        held_valid_reg <= fill_fault || drain_fault;
      end
    end
  end

  always @(posedge clk) begin
    if (ev_free) begin
      if (held_valid_reg) begin
        ev_addr_reg <= held_addr_reg;
      end else if (fill_fault) begin
        ev_addr_reg <= fill_addr;
      end else begin
        ev_addr_reg <= drain_addr;
      end
    end

    if (ev_free && held_valid_reg && fill_fault) begin
      held_addr_reg <= fill_addr;
    end else if (ev_free || !held_valid_reg) begin
      held_addr_reg <= (!ev_free && fill_fault) ? fill_addr : drain_addr;
    end
  end

  // the first cycle of a reset still shows the event register of before
  assign ev_valid = rst_n && ev_valid_reg;
  assign ev_code = `SMN_EV_PSUM_PARITY;
  assign ev_unit = `SMN_UNIT_ACCUM;
  // the column field keeps its 8 bits, of which the index of a column uses the low ones
  assign ev_addr = {
    {(`SMN_AXI_AW - EV_ADDR_W) {1'b0}},
    ev_addr_reg[EV_HELD_W-1:COL_INDEX_W],
    {(COL_W - COL_INDEX_W) {1'b0}},
    ev_addr_reg[COL_INDEX_W-1:0]
  };
  assign ev_dropped = dropped_reg;

  assign idle = !sweep_active_reg && !in_valid_reg && !hold_valid_reg && !add_valid_reg && !wb_valid_reg &&
                !drain_valid_reg && !out_valid_reg && !held_valid_reg && !ev_valid_reg &&
                (dropped_reg == 2'd0);

endmodule
