`include "smn_defs.vh"

module smn_spad_port #(
    parameter DATA_W = 256,
    parameter READS  = 1,
    parameter WRITES = 0,
    parameter SHAPED = 1
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           accept,
    // a port that only reads or only writes, or whose slots follow from the
    // parameter flag, leaves some of the request unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                           request_read,
    input  wire [                          DATA_W/64-1:0] request_slots,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                           request_param,
    input  wire [                                    2:0] request_group,
    input  wire                                           request_carry,
    input  wire [                                    2:0] request_lane,
    input  wire [                                   10:0] request_row,
    input  wire [`SMN_SPAD_GROUPS*`SMN_SPAD_LANES*64-1:0] bank_data,
    input  wire [   `SMN_SPAD_GROUPS*`SMN_SPAD_LANES-1:0] bank_double,
    input  wire [                                   63:0] param_data,
    input  wire                                           param_double,
    output wire                                           rsp_valid,
    output wire [                             DATA_W-1:0] rsp_data,
    output wire                                           rsp_poison,
    output wire [                                    3:0] stages,
    output wire [                                    2:0] inflight,
    output wire [                                    2:0] inflight_next,
    output wire                                           ev_push,
    output wire [                       `SMN_SPAD_AW-1:0] ev_addr,
    output wire [                    `SMN_SPAD_LANES-1:0] ev_mask,
    output wire                                           ev_carry
);

  localparam LANES = `SMN_SPAD_LANES;
  localparam SLOTS = DATA_W / 64;
  localparam [LANES-1:0] SLOT_MASK = {LANES{1'b1}} >> (LANES - SLOTS);
  localparam GROUP_BITS = LANES * 64;

  reg  [             3:0] valid_reg;
  reg  [             2:0] param_reg;
  reg  [             8:0] group_reg;
  reg  [             2:0] carry_reg;
  reg  [             8:0] lane_reg;
  reg  [            32:0] row_reg;

  reg                     ev_push_reg;
  reg  [`SMN_SPAD_AW-1:3] ev_addr_reg;
  reg  [       SLOTS-1:0] ev_mask_reg;
  reg                     ev_carry_reg;
  reg  [`SMN_SPAD_AW-1:3] request_addr;
  wire                    any_double;

  // a port that only writes returns no data
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    read4;
  wire [      DATA_W-1:0] slot_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             2:0] group4;
  wire [             2:0] lane4;
  wire [             7:0] slots4;
  wire [            10:0] row4;
  wire [  GROUP_BITS-1:0] group_data;
  wire [       LANES-1:0] group_double;
  wire [       LANES-1:0] slot_double;
  wire [       LANES-1:0] below_start;

  genvar bank_lane;
  genvar slot;

  // request information, three stages from the grant to the check stage
  // and one more to the event queue; the first stage is the buffer head
  // outside
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], accept};
    end
  end

  always @(posedge clk) begin
    param_reg <= {param_reg[1:0], request_param};
    group_reg <= {group_reg[5:0], request_group};
    carry_reg <= {carry_reg[1:0], request_carry};
    lane_reg  <= {lane_reg[5:0], request_lane};
    row_reg   <= {row_reg[21:0], request_row};
  end

  generate
    if (READS && WRITES) begin : g_read
      reg [2:0] read_reg;

      always @(posedge clk) begin
        read_reg <= {read_reg[1:0], request_read};
      end

      assign read4 = read_reg[2];
    end else begin : g_fixed_read
      assign read4 = READS != 0;
    end

    if (SHAPED) begin : g_slots
      reg [3*SLOTS-1:0] slots_reg;

      always @(posedge clk) begin
        slots_reg <= {slots_reg[2*SLOTS-1:0], request_slots};
      end

      for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
        if (slot < SLOTS) begin : g_used
          assign slots4[slot] = slots_reg[2*SLOTS+slot];
        end else begin : g_unused
          assign slots4[slot] = 1'b0;
        end
      end
    end else begin : g_fixed_slots
      assign slots4 = param_reg[2] ? 8'h01 : SLOT_MASK;
    end
  endgenerate

  assign group4 = group_reg[8:6];
  assign lane4 = lane_reg[8:6];
  assign row4 = row_reg[32:22];

  // gather the lanes in request order; a carried request takes the lanes
  // below its start lane from the next group
  assign below_start = ~(8'hff << lane4);

  generate
    for (bank_lane = 0; bank_lane < LANES; bank_lane = bank_lane + 1) begin : g_bank
      wire [2:0] bank_group;

      assign bank_group = group4 + {2'b00, carry_reg[2] && below_start[bank_lane]};
      assign group_data[bank_lane*64+:64] = bank_data[(bank_group*LANES+bank_lane)*64+:64];
      assign group_double[bank_lane] = bank_double[bank_group*LANES+bank_lane];
    end

    for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
      wire [2:0] lane;

      assign lane = lane4 + slot[2:0];

      if (slot == 0) begin : g_first
        assign slot_double[0] = slots4[0] && (param_reg[2] ? param_double : group_double[lane]);
        assign slot_data[63:0] = !slots4[0] ? 64'd0 : param_reg[2] ? param_data :
            group_data[lane*64+:64];
      end else begin : g_other
        assign slot_double[slot] = slots4[slot] && !param_reg[2] && group_double[lane];
        if (slot < SLOTS) begin : g_data
          assign slot_data[slot*64+:64] = (slots4[slot] && !param_reg[2]) ?
              group_data[lane*64+:64] : 64'd0;
        end
      end
    end
  endgenerate

  // request address, without its byte bits, and the slots that found a
  // double-bit error
  always @(*) begin
    request_addr = {(`SMN_SPAD_AW - 3) {1'b0}};
    if (param_reg[2]) begin
      request_addr[`SMN_SPAD_PARAM_BIT]   = 1'b1;
      request_addr[`SMN_PARAM_WORD_MSB:3] = row4;
    end else begin
      request_addr[`SMN_SPAD_GROUP_MSB:`SMN_SPAD_GROUP_LSB] = group4;
      request_addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] = row4;
      request_addr[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB] = lane4;
    end
  end

  assign any_double = |slot_double;

  // The event is posted one cycle after the check stage, because the error
  // flags of the banks and the event queues do not fit one cycle together.
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_push_reg <= 1'b0;
    end else begin
      ev_push_reg <= valid_reg[2] && any_double;
    end
  end

  // a word address has no byte bits, and a narrow port no upper slots
  always @(posedge clk) begin
    ev_addr_reg  <= request_addr;
    ev_mask_reg  <= slot_double[SLOTS-1:0];
    ev_carry_reg <= carry_reg[2];
  end

  assign ev_push = ev_push_reg;
  assign ev_addr = {ev_addr_reg, 3'b000};
  generate
    if (SLOTS < LANES) begin : g_narrow
      assign ev_mask = {{(LANES - SLOTS) {1'b0}}, ev_mask_reg};
    end else begin : g_wide
      assign ev_mask = ev_mask_reg;
    end
  endgenerate
  assign ev_carry = ev_carry_reg;

  // return register
  generate
    if (READS) begin : g_return
      reg [DATA_W-1:0] rsp_data_reg;

      always @(posedge clk) begin
        if (valid_reg[2] && read4) begin
          rsp_data_reg <= slot_data;
        end
      end

      // a port that only reads answers every request, so the last stage
      // and the event flag serve as its response flags
      if (WRITES) begin : g_flags
        reg rsp_valid_reg;
        reg rsp_poison_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            rsp_valid_reg  <= 1'b0;
            rsp_poison_reg <= 1'b0;
          end else begin
            rsp_valid_reg  <= valid_reg[2] && read4;
            rsp_poison_reg <= valid_reg[2] && read4 && any_double;
          end
        end

        assign rsp_valid  = rsp_valid_reg;
        assign rsp_poison = rsp_poison_reg;
      end else begin : g_read_flags
        assign rsp_valid  = valid_reg[3];
        assign rsp_poison = ev_push_reg;
      end

      assign rsp_data = rsp_data_reg;
    end else begin : g_no_return
      assign rsp_valid  = 1'b0;
      assign rsp_data   = {DATA_W{1'b0}};
      assign rsp_poison = 1'b0;
    end
  endgenerate
  assign stages = valid_reg;
  assign inflight = {2'b00, valid_reg[0]} + {2'b00, valid_reg[1]} + {2'b00, valid_reg[2]} +
      {2'b00, valid_reg[3]};
  assign inflight_next = {2'b00, accept} + {2'b00, valid_reg[0]} + {2'b00, valid_reg[1]} +
      {2'b00, valid_reg[2]};

endmodule
