`include "smn_defs.vh"

module smn_spad_corr (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire [   `SMN_SPAD_GROUPS*`SMN_SPAD_LANES-1:0] bank_corr,
    input  wire [`SMN_SPAD_GROUPS*`SMN_SPAD_LANES*11-1:0] bank_row,
    input  wire                                           param_corr,
    input  wire [                                   10:0] param_late_row,
    output wire [                                    3:0] ecc_corr_inc,
    output wire [                       `SMN_SPAD_AW-1:0] ecc_corr_addr
);

  localparam SAW = `SMN_SPAD_AW;
  localparam GROUPS = `SMN_SPAD_GROUPS;
  localparam LANES = `SMN_SPAD_LANES;
  localparam INC_MAX = 15;

  // a cycle can correct up to 65 words but the port counts 15 at a time, so
  // the rest is carried into later cycles
  localparam PENDING_W = 16;

  reg [ GROUPS*4-1:0] group_corr_count_reg;
  reg [   GROUPS-1:0] group_corr_any_reg;
  reg [GROUPS*14-1:0] group_corr_addr_reg;
  reg                 param_corr_reg;
  reg [PENDING_W-1:0] corr_pending_reg;
  reg [          3:0] ecc_corr_inc_reg;
  reg [      SAW-1:3] ecc_corr_addr_reg;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_corr
      reg     [ 3:0] count;
      reg     [13:0] first;
      reg            any;

      integer        bank;
      always @(*) begin
        count = 4'd0;
        first = 14'd0;
        any   = 1'b0;
        for (bank = LANES - 1; bank >= 0; bank = bank - 1) begin
          if (bank_corr[group*LANES+bank]) begin
            count = count + 4'd1;
            any   = 1'b1;
            first = {bank_row[(group*LANES+bank)*11+:11], bank[2:0]};
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          group_corr_count_reg[group*4+:4] <= 4'd0;
          group_corr_any_reg[group] <= 1'b0;
        end else begin
          group_corr_count_reg[group*4+:4] <= count;
          group_corr_any_reg[group] <= any;
        end
      end

      always @(posedge clk) begin
        group_corr_addr_reg[group*14+:14] <= first;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      param_corr_reg <= 1'b0;
    end else begin
      param_corr_reg <= param_corr;
    end
  end

  reg     [          6:0] corr_new;
  reg     [      SAW-1:3] corr_new_addr;
  reg     [          6:0] corr_new_reg;
  reg     [      SAW-1:3] corr_new_addr_reg;
  reg     [PENDING_W-1:0] corr_total;
  reg     [          3:0] corr_out;

  // sum over the groups; addresses of words have no byte bits
  integer                 corr_group;
  always @(*) begin
    corr_new = {6'd0, param_corr_reg};
    corr_new_addr = {
      1'b1, {(`SMN_SPAD_PARAM_BIT - `SMN_PARAM_WORD_MSB - 1) {1'b0}}, param_late_row
    };
    for (corr_group = GROUPS - 1; corr_group >= 0; corr_group = corr_group - 1) begin
      corr_new = corr_new + {3'd0, group_corr_count_reg[corr_group*4+:4]};
      if (group_corr_any_reg[corr_group]) begin
        corr_new_addr = {
          1'b0,
          corr_group[2:0],
          group_corr_addr_reg[corr_group*14+3+:11],
          group_corr_addr_reg[corr_group*14+:3]
        };
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_new_reg <= 7'd0;
    end else begin
      corr_new_reg <= corr_new;
    end
  end

  always @(posedge clk) begin
    corr_new_addr_reg <= corr_new_addr;
  end

  // carry what the port cannot count this cycle
  always @(*) begin
    corr_total = corr_pending_reg + {{(PENDING_W - 7) {1'b0}}, corr_new_reg};
    if (corr_total < corr_pending_reg) begin
      corr_total = {PENDING_W{1'b1}};
    end
    corr_out = (corr_total > INC_MAX) ? INC_MAX[3:0] : corr_total[3:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_pending_reg  <= {PENDING_W{1'b0}};
      ecc_corr_inc_reg  <= 4'd0;
      ecc_corr_addr_reg <= {(SAW - 3) {1'b0}};
    end else begin
      corr_pending_reg <= corr_total - {{(PENDING_W - 4) {1'b0}}, corr_out};
      ecc_corr_inc_reg <= corr_out;
      if (corr_new_reg != 7'd0) begin
        ecc_corr_addr_reg <= corr_new_addr_reg;
      end
    end
  end

  assign ecc_corr_inc  = ecc_corr_inc_reg;
  assign ecc_corr_addr = {ecc_corr_addr_reg, 3'b000};

endmodule
