`include "smn_defs.vh"

module smn_accum_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       abort,
    input logic                       ac_valid,
    input logic                       ac_bank,
    input logic [`SMN_PSUM_ROW_W-1:0] ac_row,
    input logic                       ac_bias_valid,
    input logic                       ac_bias_bank,
    input logic [                1:0] bank_free,
    input logic [                1:0] bank_full,
    input logic                       rd_valid,
    input logic                       rd_bank,
    input logic                       release_valid,
    input logic                       release_bank,
    input logic                       ev_valid,
    input logic                       ev_ready,
    input logic [    `SMN_AXI_AW-1:0] ev_addr,
    input logic [    `SMN_CODE_W-1:0] ev_code,
    input logic [    `SMN_UNIT_W-1:0] ev_unit,
    input logic                       fill_rd_en,
    input logic                       in_bank_reg,
    input logic                       sweep_active_reg,
    input logic                       in_valid_reg,
    input logic                       hold_valid_reg
);

  localparam REVISIT = 8;
  localparam ROW_W = `SMN_PSUM_ROW_W;

  // rows of the last seven cycles
  logic [REVISIT-2:0] past_valid;
  logic [REVISIT-2:0] past_bank;
  logic [  ROW_W-1:0] past_row   [REVISIT-1];
  logic               revisit;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[REVISIT-3:0], ac_valid};
    end
    past_bank   <= {past_bank[REVISIT-3:0], ac_bank};
    past_row[0] <= ac_row;
    for (int i = 1; i < REVISIT - 1; i++) begin
      past_row[i] <= past_row[i-1];
    end
  end

  always_comb begin
    revisit = 1'b0;
    for (int i = 0; i < REVISIT - 1; i++) begin
      if (past_valid[i] && (past_bank[i] == ac_bank) && (past_row[i] == ac_row)) begin
        revisit = 1'b1;
      end
    end
  end

  // array side
  row_not_revisited :
  assert property (@(posedge clk) disable iff (!rst_n || abort) ac_valid |-> !revisit);

  row_into_filling_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   ac_valid |-> !bank_free[ac_bank] && !bank_full[ac_bank]);

  bias_into_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   ac_bias_valid |-> bank_free[ac_bias_bank]);

  free_falls_after_bias :
  assert property (@(posedge clk) disable iff (!rst_n || abort) ac_bias_valid |=> !bank_free[$past(
      ac_bias_bank
  )]);

  no_traffic_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sweep_active_reg |-> !ac_valid && !ac_bias_valid && !rd_valid && bank_free == 2'b00);

  // requantizer side
  read_of_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort) rd_valid |-> bank_full[rd_bank]);

  release_of_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   release_valid |-> bank_full[release_bank]);

  free_after_release :
  assert property (@(posedge clk) disable iff (!rst_n || abort) release_valid |=> bank_free[$past(
      release_bank
  )]);

  one_read_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(fill_rd_en && rd_valid && (in_bank_reg == rd_bank)));

  // fill pipeline
  hold_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_reg |-> $past(
      rst_n
  ) && ($past(
      in_valid_reg && !abort
  )));

  // bank states
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    free_or_full :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_free[bank] && bank_full[bank]));
  end

  // events
  event_is_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_valid |-> ev_code == `SMN_EV_PSUM_PARITY && ev_unit == `SMN_UNIT_ACCUM);

  event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_addr
  ));

endmodule

bind smn_accum smn_accum_chk u_accum_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .ac_valid        (ac_valid),
    .ac_bank         (ac_bank),
    .ac_row          (ac_row),
    .ac_bias_valid   (ac_bias_valid),
    .ac_bias_bank    (ac_bias_bank),
    .bank_free       (bank_free),
    .bank_full       (bank_full),
    .rd_valid        (rd_valid),
    .rd_bank         (rd_bank),
    .release_valid   (release_valid),
    .release_bank    (release_bank),
    .ev_valid        (ev_valid),
    .ev_ready        (ev_ready),
    .ev_addr         (ev_addr),
    .ev_code         (ev_code),
    .ev_unit         (ev_unit),
    .fill_rd_en      (fill_rd_en),
    .in_bank_reg     (in_bank_reg),
    .sweep_active_reg(sweep_active_reg),
    .in_valid_reg    (in_valid_reg),
    .hold_valid_reg  (hold_valid_reg)
);
