module smn_ram_tb (
    input  wire         clk,
    input  wire         sp_ce,
    input  wire         sp_we,
    input  wire [ 11:0] sp_addr,
    input  wire [ 71:0] sp_wdata,
    output wire [ 71:0] sp_rdata_deep,
    output wire [ 71:0] sp_rdata_bank,
    output wire [ 71:0] sp_rdata_short,
    output wire [ 15:0] sp_rdata_flop,
    input  wire         rf_rd_en,
    input  wire [  6:0] rf_rd_addr,
    input  wire         rf_wr_en,
    input  wire [  6:0] rf_wr_addr,
    input  wire [263:0] rf_wr_data,
    output wire [263:0] rf_rd_data_wide,
    output wire [263:0] rf_rd_data_deep,
    output wire [ 15:0] rf_rd_data_flop
);

  // two macro rows deep
  smn_ram_sp #(
      .WIDTH(72),
      .DEPTH(4096)
  ) u_sp_deep (
      .clk  (clk),
      .ce   (sp_ce),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata_deep)
  );

  // one scratchpad bank
  smn_ram_sp #(
      .WIDTH(72),
      .DEPTH(2048)
  ) u_sp_bank (
      .clk  (clk),
      .ce   (sp_ce && !sp_addr[11]),
      .we   (sp_we),
      .addr (sp_addr[10:0]),
      .wdata(sp_wdata),
      .rdata(sp_rdata_bank)
  );

  // macro only partly used
  smn_ram_sp #(
      .WIDTH(72),
      .DEPTH(256)
  ) u_sp_short (
      .clk  (clk),
      .ce   (sp_ce && (sp_addr[11:8] == 4'd0)),
      .we   (sp_we),
      .addr (sp_addr[7:0]),
      .wdata(sp_wdata),
      .rdata(sp_rdata_short)
  );

  // small enough for flops
  smn_ram_sp #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_sp_flop (
      .clk  (clk),
      .ce   (sp_ce && (sp_addr[11:6] == 6'd0)),
      .we   (sp_we),
      .addr (sp_addr[5:0]),
      .wdata(sp_wdata[15:0]),
      .rdata(sp_rdata_flop)
  );

  smn_ram_1r1w #(
      .WIDTH(264),
      .DEPTH(64)
  ) u_rf_wide (
      .clk    (clk),
      .rd_en  (rf_rd_en && !rf_rd_addr[6]),
      .rd_addr(rf_rd_addr[5:0]),
      .rd_data(rf_rd_data_wide),
      .wr_en  (rf_wr_en && !rf_wr_addr[6]),
      .wr_addr(rf_wr_addr[5:0]),
      .wr_data(rf_wr_data)
  );

  smn_ram_1r1w #(
      .WIDTH(264),
      .DEPTH(128)
  ) u_rf_deep (
      .clk    (clk),
      .rd_en  (rf_rd_en),
      .rd_addr(rf_rd_addr),
      .rd_data(rf_rd_data_deep),
      .wr_en  (rf_wr_en),
      .wr_addr(rf_wr_addr),
      .wr_data(rf_wr_data)
  );

  smn_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(16)
  ) u_rf_flop (
      .clk    (clk),
      .rd_en  (rf_rd_en && (rf_rd_addr[6:4] == 3'd0)),
      .rd_addr(rf_rd_addr[3:0]),
      .rd_data(rf_rd_data_flop),
      .wr_en  (rf_wr_en && (rf_wr_addr[6:4] == 3'd0)),
      .wr_addr(rf_wr_addr[3:0]),
      .wr_data(rf_wr_data[15:0])
  );

endmodule
