module smn_ram_sp #(
    parameter WIDTH = 72,
    parameter DEPTH = 2048
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam USE_MACRO = (WIDTH * DEPTH) > 4096;
  localparam MACRO_W = 39;
  localparam MACRO_D = 2048;
  localparam MACRO_AW = 11;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam PAD_W = COLS * MACRO_W;

  generate
    if (USE_MACRO) begin : g_macro
      wire [31:0] addr_wide;
      wire [MACRO_AW-1:0] macro_addr;
      wire [PAD_W-1:0] wdata_pad;
      // the padding bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROWS*PAD_W-1:0] rdata_rows;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [31:0] row_sel;

      assign addr_wide = {{(32 - ADDR_W) {1'b0}}, addr};
      assign macro_addr = addr_wide[MACRO_AW-1:0];
      assign row_sel = addr_wide >> MACRO_AW;
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end


      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ce;

        assign row_ce = ce && (row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
              .rd_out (rdata_rows[row*PAD_W+col*MACRO_W+:MACRO_W])
          );
        end
      end

      if (ROWS > 1) begin : g_rdata_mux
        reg [$clog2(ROWS)-1:0] row_sel_reg;

        // row select of the read, aligned with the macro output
        always @(posedge clk) begin
          if (ce && !we) begin
            row_sel_reg <= row_sel[$clog2(ROWS)-1:0];
          end
        end

        assign rdata = rdata_rows[row_sel_reg*PAD_W+:WIDTH];
      end else begin : g_rdata_one
        assign rdata = rdata_rows[WIDTH-1:0];
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
