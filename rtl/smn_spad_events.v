`include "smn_defs.vh"

module smn_spad_events #(
    parameter NUM_SRC = 8,
    parameter DEPTH = 4,
    parameter [NUM_SRC*`SMN_UNIT_W-1:0] SRC_UNIT = {NUM_SRC{`SMN_UNIT_SPAD}},
    parameter [NUM_SRC*`SMN_CODE_W-1:0] SRC_CODE = {NUM_SRC{`SMN_EV_ECC_DOUBLE}}
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                  NUM_SRC-1:0] push,
    input  wire [     NUM_SRC*`SMN_SPAD_AW-1:0] push_addr,
    output wire [NUM_SRC*($clog2(DEPTH)+1)-1:0] count,
    output wire                                 ev_valid,
    output wire [              `SMN_CODE_W-1:0] ev_code,
    output wire [              `SMN_UNIT_W-1:0] ev_unit,
    output wire [              `SMN_AXI_AW-1:0] ev_addr
);

  localparam SAW = `SMN_SPAD_AW;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam SRC_W = $clog2(NUM_SRC);

  wire [    NUM_SRC-1:0] nonempty;
  wire [NUM_SRC*SAW-1:0] head_addr;
  reg  [    NUM_SRC-1:0] pop;
  reg  [      SRC_W-1:0] ptr_reg;
  reg  [      SRC_W-1:0] select;
  reg                    select_found;
  reg  [      SRC_W-1:0] index;

  reg                    ev_valid_reg;
  reg  [`SMN_CODE_W-1:0] ev_code_reg;
  reg  [`SMN_UNIT_W-1:0] ev_unit_reg;
  reg  [        SAW-1:0] ev_addr_reg;

  // one queue per source
  genvar source;
  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_queue
      reg [    SAW-1:0] entry_reg  [0:DEPTH-1];
      reg [  PTR_W-1:0] wr_ptr_reg;
      reg [  PTR_W-1:0] rd_ptr_reg;
      reg [COUNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
        end else begin
          if (push[source]) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (pop[source]) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          if (push[source] && !pop[source]) begin
            count_reg <= count_reg + 1'b1;
          end else if (!push[source] && pop[source]) begin
            count_reg <= count_reg - 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push[source]) begin
          entry_reg[wr_ptr_reg] <= push_addr[source*SAW+:SAW];
        end
      end

      assign nonempty[source] = count_reg != {COUNT_W{1'b0}};
      assign head_addr[source*SAW+:SAW] = entry_reg[rd_ptr_reg];
      assign count[source*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

  // round-robin drain, one event a cycle
  integer step;
  always @(*) begin
    select = ptr_reg;
    select_found = 1'b0;
    pop = {NUM_SRC{1'b0}};
    for (step = 0; step < NUM_SRC; step = step + 1) begin
      index = ptr_reg + step[SRC_W-1:0];
      if (nonempty[index] && !select_found) begin
        select_found = 1'b1;
        select = index;
      end
    end
    if (select_found) begin
      pop[select] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg      <= {SRC_W{1'b0}};
      ev_valid_reg <= 1'b0;
      ev_code_reg  <= `SMN_EV_NONE;
      ev_unit_reg  <= {`SMN_UNIT_W{1'b0}};
    end else begin
      ev_valid_reg <= select_found;
      if (select_found) begin
        ptr_reg     <= select + 1'b1;
        ev_code_reg <= SRC_CODE[select*`SMN_CODE_W+:`SMN_CODE_W];
        ev_unit_reg <= SRC_UNIT[select*`SMN_UNIT_W+:`SMN_UNIT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (select_found) begin
      ev_addr_reg <= head_addr[select*SAW+:SAW];
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_code  = ev_code_reg;
  assign ev_unit  = ev_unit_reg;
  assign ev_addr  = {{(`SMN_AXI_AW - SAW) {1'b0}}, ev_addr_reg};

endmodule
