`include "smn_defs.vh"

module smn_array #(
    parameter NUM_PE   = 32,
    parameter PE_MULTS = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // abort is the engine-wide port name, also a C library symbol in the simulation model
    // verilator lint_off SYMRSVDWORD
    input  wire                       abort,
    // verilator lint_on SYMRSVDWORD
    output wire                       idle,
    output wire                       busy,
    input  wire                       tc_valid,
    output wire                       tc_ready,
    input  wire [    `SMN_MODE_W-1:0] tc_mode,
    input  wire                       tc_bank,
    input  wire                       tc_first,
    input  wire                       tc_last,
    // verilator lint_off UNUSEDSIGNAL
    // address and pitch bits [1:0] are zero by contract, which the checker asserts
    input  wire [   `SMN_SPAD_AW-1:0] tc_w_addr,
    input  wire [               15:0] tc_w_pitch,
    input  wire                       tc_bias_en,
    input  wire [   `SMN_SPAD_AW-1:0] tc_bias_addr,
    input  wire [   `SMN_SPAD_AW-1:0] tc_x_addr,
    input  wire [               15:0] tc_x_pitch,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [  `SMN_PSUM_ROW_W:0] tc_rows,
    input  wire [  `SMN_PSUM_ROW_W:0] tc_rows_valid,
    input  wire [                5:0] tc_k_valid,
    input  wire [                5:0] tc_n_valid,
    output wire                       tc_loaded,
    input  wire [                1:0] bank_free,
    output wire                       ac_valid,
    output wire                       ac_bank,
    output wire [`SMN_PSUM_ROW_W-1:0] ac_row,
    output wire                       ac_first,
    output wire                       ac_end,
    output wire [      NUM_PE*32-1:0] ac_data,
    output wire                       ac_bias_valid,
    output wire                       ac_bias_bank,
    output wire [      NUM_PE*32-1:0] ac_bias_data,
    output wire                       str_req_valid,
    input  wire                       str_req_ready,
    output wire [   `SMN_SPAD_AW-1:0] str_req_addr,
    output wire [                3:0] str_req_lanes,
    input  wire                       str_rsp_valid,
    input  wire [    `SMN_AXI_DW-1:0] str_rsp_data,
    output wire                       tld_req_valid,
    input  wire                       tld_req_ready,
    output wire [   `SMN_SPAD_AW-1:0] tld_req_addr,
    output wire                       tld_req_wide,
    output wire [                7:0] tld_req_lanes,
    input  wire                       tld_rsp_valid,
    input  wire [  2*`SMN_AXI_DW-1:0] tld_rsp_data
);

  localparam ROW_W = `SMN_PSUM_ROW_W;
  localparam ACT_W = PE_MULTS * 8;
  localparam TILE_W = PE_MULTS * 4;
  // operands, products, groups, trees and result
  localparam PE_DEPTH = 5;
  localparam META_W = ROW_W + 3;

  // command whose tile is in the shadow registers
  reg                        tile_busy_reg;
  reg                        pending_valid_reg;
  reg                        pending_loaded_reg;
  reg                        pending_bank_reg;
  reg                        pending_first_reg;
  reg                        pending_last_reg;
  reg  [    `SMN_MODE_W-1:0] pending_mode_reg;
  reg  [            ROW_W:0] pending_rows_reg;
  reg  [            ROW_W:0] pending_rows_valid_reg;
  reg  [                5:0] pending_k_valid_reg;

  // command streaming into the array
  reg                        run_valid_reg;
  reg                        run_bank_reg;
  reg                        run_first_reg;
  reg                        run_last_reg;
  reg  [          ROW_W-1:0] run_row_reg;
  reg  [          ROW_W-1:0] run_last_row_reg;
  reg  [            ROW_W:0] run_rows_valid_reg;

  // row issue stage
  reg                        issue_valid_reg;
  reg                        issue_load_reg;
  reg  [         META_W-1:0] issue_meta_reg;
  reg  [          ACT_W-1:0] issue_act_reg;
  reg                        issue_signed_reg;
  reg                        issue_wide_reg;
  reg                        busy_reg;

  // fan-out stage
  reg                        fan_valid_reg;
  reg                        fan_load_reg;
  reg  [         META_W-1:0] fan_meta_reg;
  reg  [          ACT_W-1:0] fan_act_reg;
  reg                        fan_signed_reg;
  reg                        fan_wide_reg;

  // operands and width flags of every element
  reg  [          ACT_W-1:0] operand_act_reg;
  reg                        operand_signed_reg;
  reg                        operand_wide_reg;
  reg                        product_wide_reg;
  reg                        group_wide_reg;
  reg                        tree_wide_reg;

  // row tags alongside the element pipelines
  reg  [       PE_DEPTH-1:0] pipe_valid_reg;
  reg  [PE_DEPTH*META_W-1:0] pipe_meta_reg;

  reg                        bias_valid_reg;

  wire                       accept;
  wire                       loaded;
  wire                       pending_ready;
  wire                       head_ready;
  wire [          ACT_W-1:0] head_act;
  wire                       head_signed;
  wire                       head_wide;
  wire                       pop;
  wire                       pop_last;
  wire                       launch;
  wire                       stream_idle;
  wire                       loader_idle;
  wire [  NUM_PE*TILE_W-1:0] tile;
  wire [         META_W-1:0] pop_meta;
  wire [         META_W-1:0] out_meta;

  // command accept
  assign tc_ready = !tile_busy_reg && !abort;
  assign accept   = tc_valid && tc_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tile_busy_reg <= 1'b0;
      pending_valid_reg <= 1'b0;
      pending_loaded_reg <= 1'b0;
    end else begin
      if (accept) begin
        tile_busy_reg <= 1'b1;
      end else if (fan_load_reg) begin
        tile_busy_reg <= 1'b0;
      end
      if (accept) begin
        pending_valid_reg <= 1'b1;
      end else if (launch) begin
        pending_valid_reg <= 1'b0;
      end
      if (accept || launch) begin
        pending_loaded_reg <= 1'b0;
      end else if (loaded) begin
        pending_loaded_reg <= 1'b1;
      end
    end
  end

  // The stream and the loader read the mode, row counts and K lanes from here,
  // because synthesis would merge their own copies of these fields.
  always @(posedge clk) begin
    if (accept) begin
      pending_bank_reg       <= tc_bank;
      pending_first_reg      <= tc_first;
      pending_last_reg       <= tc_last;
      pending_mode_reg       <= tc_mode;
      pending_rows_reg       <= tc_rows;
      pending_rows_valid_reg <= tc_rows_valid;
      pending_k_valid_reg    <= tc_k_valid;
    end
  end

  smn_tile_loader #(
      .NUM_PE  (NUM_PE),
      .PE_MULTS(PE_MULTS)
  ) u_loader (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .idle           (loader_idle),
      .start          (accept),
      .start_mode     (tc_mode),
      .start_w_addr   (tc_w_addr[`SMN_SPAD_AW-1:2]),
      .start_w_pitch  (tc_w_pitch[15:2]),
      .start_bias_en  (tc_bias_en),
      .start_bias_addr(tc_bias_addr[`SMN_SPAD_AW-1:2]),
      .start_k_valid  (tc_k_valid),
      .start_n_valid  (tc_n_valid),
      .mode           (pending_mode_reg),
      .k_valid        (pending_k_valid_reg),
      .loaded         (loaded),
      .tile           (tile),
      .bias           (ac_bias_data),
      .tld_req_valid  (tld_req_valid),
      .tld_req_ready  (tld_req_ready),
      .tld_req_addr   (tld_req_addr),
      .tld_req_wide   (tld_req_wide),
      .tld_req_lanes  (tld_req_lanes),
      .tld_rsp_valid  (tld_rsp_valid),
      .tld_rsp_data   (tld_rsp_data)
  );

  smn_act_stream #(
      .PE_MULTS(PE_MULTS)
  ) u_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .idle           (stream_idle),
      .start          (accept),
      .start_x_addr   (tc_x_addr[`SMN_SPAD_AW-1:2]),
      .start_x_pitch  (tc_x_pitch[15:2]),
      .wait_mode      (pending_mode_reg),
      .wait_rows      (pending_rows_reg),
      .wait_rows_valid(pending_rows_valid_reg),
      .wait_k_valid   (pending_k_valid_reg),
      .head_ready     (head_ready),
      .pop            (pop),
      .head_act       (head_act),
      .head_signed    (head_signed),
      .head_wide      (head_wide),
      .str_req_valid  (str_req_valid),
      .str_req_ready  (str_req_ready),
      .str_req_addr   (str_req_addr),
      .str_req_lanes  (str_req_lanes),
      .str_rsp_valid  (str_rsp_valid),
      .str_rsp_data   (str_rsp_data)
  );

  // launch, the cycle the bank is taken
  assign pending_ready = pending_valid_reg && (pending_loaded_reg || loaded);
  assign pop = run_valid_reg && head_ready && !abort;
  assign pop_last = pop && run_row_reg == run_last_row_reg;
  assign launch = pending_ready && (!run_valid_reg || pop_last)
                  && (!pending_first_reg || bank_free[pending_bank_reg]) && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      run_valid_reg  <= 1'b0;
      bias_valid_reg <= 1'b0;
    end else begin
      if (launch) begin
        run_valid_reg <= 1'b1;
      end else if (pop_last) begin
        run_valid_reg <= 1'b0;
      end
      bias_valid_reg <= launch && pending_first_reg;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      run_bank_reg       <= pending_bank_reg;
      run_first_reg      <= pending_first_reg;
      run_last_reg       <= pending_last_reg;
      run_row_reg        <= {ROW_W{1'b0}};
      run_last_row_reg   <= pending_rows_reg[ROW_W-1:0] - 1'b1;
      run_rows_valid_reg <= pending_rows_valid_reg;
    end else if (pop) begin
      run_row_reg <= run_row_reg + 1'b1;
    end
  end

  // row issue
  assign pop_meta = {run_bank_reg, run_first_reg, pop_last && run_last_reg, run_row_reg};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      issue_valid_reg <= 1'b0;
      issue_load_reg  <= 1'b0;
      busy_reg        <= 1'b0;
    end else begin
      issue_valid_reg <= pop;
      issue_load_reg  <= pop && run_row_reg == {ROW_W{1'b0}};
      busy_reg        <= pop && {1'b0, run_row_reg} < run_rows_valid_reg;
    end
  end

  always @(posedge clk) begin
    issue_meta_reg   <= pop_meta;
    issue_act_reg    <= head_act;
    issue_signed_reg <= head_signed;
    issue_wide_reg   <= head_wide;
  end

  // fan-out stage
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      fan_valid_reg <= 1'b0;
      fan_load_reg  <= 1'b0;
    end else begin
      fan_valid_reg <= issue_valid_reg;
      fan_load_reg  <= issue_load_reg;
    end
  end

  always @(posedge clk) begin
    fan_meta_reg   <= issue_meta_reg;
    fan_act_reg    <= issue_act_reg;
    fan_signed_reg <= issue_signed_reg;
    fan_wide_reg   <= issue_wide_reg;
  end

  // Every element reads the same operand and flag registers. Synthesis merges
  // copies of a register, so the fan-out is left to the buffers of layout.
  always @(posedge clk) begin
    operand_act_reg    <= fan_act_reg;
    operand_signed_reg <= fan_signed_reg;
    operand_wide_reg   <= fan_wide_reg;
    product_wide_reg   <= operand_wide_reg;
    group_wide_reg     <= product_wide_reg;
    tree_wide_reg      <= group_wide_reg;
  end

  // elements
  genvar p;
  generate
    for (p = 0; p < NUM_PE; p = p + 1) begin : g_pe
      smn_pe #(
          .PE_MULTS(PE_MULTS)
      ) u_pe (
          .clk         (clk),
          .act         (operand_act_reg),
          .act_signed  (operand_signed_reg),
          .operand_wide(operand_wide_reg),
          .tree_wide   (tree_wide_reg),
          .load        (fan_load_reg),
          .shadow      (tile[p*TILE_W+:TILE_W]),
          .result      (ac_data[p*32+:32])
      );
    end
  endgenerate

  // row tags
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pipe_valid_reg <= {PE_DEPTH{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[PE_DEPTH-2:0], fan_valid_reg};
    end
  end

  always @(posedge clk) begin
    pipe_meta_reg <= {pipe_meta_reg[(PE_DEPTH-1)*META_W-1:0], fan_meta_reg};
  end

  assign out_meta = pipe_meta_reg[(PE_DEPTH-1)*META_W+:META_W];

  // outputs
  assign ac_valid = pipe_valid_reg[PE_DEPTH-1];
  assign ac_bank = out_meta[ROW_W+2];
  assign ac_first = out_meta[ROW_W+1];
  assign ac_end = out_meta[ROW_W];
  assign ac_row = out_meta[ROW_W-1:0];
  assign ac_bias_valid = bias_valid_reg;
  assign ac_bias_bank = run_bank_reg;
  assign tc_loaded = loaded;
  assign busy = busy_reg;
  assign idle = !tile_busy_reg && !pending_valid_reg && !run_valid_reg && !issue_valid_reg
                && !fan_valid_reg && pipe_valid_reg == {PE_DEPTH{1'b0}} && !bias_valid_reg
                && stream_idle && loader_idle;

endmodule
