module smn_ram_1r1w #(
    parameter WIDTH = 1056,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam USE_MACRO = (WIDTH * DEPTH) > 4096;
  localparam MACRO_W = 64;
  localparam MACRO_D = 64;
  localparam MACRO_AW = 6;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam PAD_W = COLS * MACRO_W;

  // a read of the word written in the same cycle returns the old contents
  generate
    if (USE_MACRO) begin : g_macro
      wire [31:0] rd_addr_wide;
      wire [31:0] wr_addr_wide;
      wire [31:0] rd_row_sel;
      wire [31:0] wr_row_sel;
      wire [PAD_W-1:0] wr_data_pad;
      // the padding bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROWS*PAD_W-1:0] rd_data_rows;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rd_addr_wide = {{(32 - ADDR_W) {1'b0}}, rd_addr};
      assign wr_addr_wide = {{(32 - ADDR_W) {1'b0}}, wr_addr};
      assign rd_row_sel   = rd_addr_wide >> MACRO_AW;
      assign wr_row_sel   = wr_addr_wide >> MACRO_AW;
      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_pad = wr_data;
      end


      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ren;
        wire row_wen;

        assign row_ren = rd_en && (rd_row_sel == row);
        assign row_wen = wr_en && (wr_row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .raddr_in (rd_addr_wide[MACRO_AW-1:0]),
              .waddr_in (wr_addr_wide[MACRO_AW-1:0]),
              .ren_in   (row_ren),
              .wen_in   (row_wen),
              .rdata_out(rd_data_rows[row*PAD_W+col*MACRO_W+:MACRO_W]),
              .wdata_in (wr_data_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      if (ROWS > 1) begin : g_rdata_mux
        reg [$clog2(ROWS)-1:0] rd_row_sel_reg;

        // row select of the read, aligned with the macro output
        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_sel_reg <= rd_row_sel[$clog2(ROWS)-1:0];
          end
        end

        assign rd_data = rd_data_rows[rd_row_sel_reg*PAD_W+:WIDTH];
      end else begin : g_rdata_one
        assign rd_data = rd_data_rows[WIDTH-1:0];
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
