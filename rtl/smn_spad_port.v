`include "smn_defs.vh"

module smn_spad_port #(
    parameter DATA_W = 256
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           accept,
    input  wire                                           accept_read,
    input  wire                                           accept_param,
    input  wire [                                    2:0] accept_group,
    input  wire                                           accept_carry,
    input  wire [                                    2:0] accept_lane,
    input  wire [                                    7:0] accept_slots,
    input  wire [                                   10:0] accept_row,
    input  wire [`SMN_SPAD_GROUPS*`SMN_SPAD_LANES*64-1:0] bank_data,
    input  wire [   `SMN_SPAD_GROUPS*`SMN_SPAD_LANES-1:0] bank_double,
    input  wire [                                   63:0] param_data,
    input  wire                                           param_double,
    output wire                                           rsp_valid,
    output wire [                             DATA_W-1:0] rsp_data,
    output wire                                           rsp_poison,
    output wire [                                    2:0] inflight,
    output wire                                           ev_push,
    output wire [                       `SMN_SPAD_AW-1:0] ev_addr,
    output wire [                    `SMN_SPAD_LANES-1:0] ev_mask,
    output wire                                           ev_carry
);

  localparam LANES = `SMN_SPAD_LANES;
  localparam SLOTS = DATA_W / 64;
  localparam GROUP_BITS = LANES * 64;

  reg  [             4:0] valid_reg;
  reg  [             3:0] read_reg;
  reg  [             3:0] param_reg;
  reg  [            11:0] group_reg;
  reg  [             3:0] carry_reg;
  reg  [            11:0] lane_reg;
  reg  [            31:0] slots_reg;
  reg  [            43:0] row_reg;

  reg                     ev_push_reg;
  reg  [`SMN_SPAD_AW-1:0] ev_addr_reg;
  reg  [       LANES-1:0] ev_mask_reg;
  reg                     ev_carry_reg;
  reg  [`SMN_SPAD_AW-1:0] request_addr;
  wire                    any_double;

  reg                     rsp_valid_reg;
  reg  [      DATA_W-1:0] rsp_data_reg;
  reg                     rsp_poison_reg;

  wire [             2:0] group4;
  wire [             2:0] lane4;
  wire [             7:0] slots4;
  wire [            10:0] row4;
  wire [  GROUP_BITS-1:0] group_data;
  wire [       LANES-1:0] group_double;
  wire [      DATA_W-1:0] slot_data;
  wire [       LANES-1:0] slot_double;
  wire [       LANES-1:0] below_start;

  // request information, four stages to the check stage and one more to
  // the event queue
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], accept};
    end
  end

  always @(posedge clk) begin
    read_reg  <= {read_reg[2:0], accept_read};
    param_reg <= {param_reg[2:0], accept_param};
    group_reg <= {group_reg[8:0], accept_group};
    carry_reg <= {carry_reg[2:0], accept_carry};
    lane_reg  <= {lane_reg[8:0], accept_lane};
    slots_reg <= {slots_reg[23:0], accept_slots};
    row_reg   <= {row_reg[32:0], accept_row};
  end

  assign group4 = group_reg[11:9];
  assign lane4 = lane_reg[11:9];
  assign slots4 = slots_reg[31:24];
  assign row4 = row_reg[43:33];

  // gather the lanes in request order; a carried request takes the lanes
  // below its start lane from the next group
  assign below_start = ~(8'hff << lane4);

  genvar bank_lane;
  genvar slot;
  generate
    for (bank_lane = 0; bank_lane < LANES; bank_lane = bank_lane + 1) begin : g_bank
      wire [2:0] bank_group;

      assign bank_group = group4 + {2'b00, carry_reg[3] && below_start[bank_lane]};
      assign group_data[bank_lane*64+:64] = bank_data[(bank_group*LANES+bank_lane)*64+:64];
      assign group_double[bank_lane] = bank_double[bank_group*LANES+bank_lane];
    end

    for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
      wire [2:0] lane;

      assign lane = lane4 + slot[2:0];

      if (slot == 0) begin : g_first
        assign slot_double[0] = slots4[0] && (param_reg[3] ? param_double : group_double[lane]);
        assign slot_data[63:0] = !slots4[0] ? 64'd0 : param_reg[3] ? param_data :
            group_data[lane*64+:64];
      end else begin : g_other
        assign slot_double[slot] = slots4[slot] && !param_reg[3] && group_double[lane];
        if (slot < SLOTS) begin : g_data
          assign slot_data[slot*64+:64] = (slots4[slot] && !param_reg[3]) ?
              group_data[lane*64+:64] : 64'd0;
        end
      end
    end
  endgenerate

  // request address and the slots that found a double-bit error
  always @(*) begin
    request_addr = {`SMN_SPAD_AW{1'b0}};
    if (param_reg[3]) begin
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
      ev_push_reg <= valid_reg[3] && any_double;
    end
  end

  always @(posedge clk) begin
    ev_addr_reg  <= request_addr;
    ev_mask_reg  <= slot_double;
    ev_carry_reg <= carry_reg[3];
  end

  assign ev_push = ev_push_reg;
  assign ev_addr = ev_addr_reg;
  assign ev_mask = ev_mask_reg;
  assign ev_carry = ev_carry_reg;

  // return register
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg  <= 1'b0;
      rsp_poison_reg <= 1'b0;
    end else begin
      rsp_valid_reg  <= valid_reg[3] && read_reg[3];
      rsp_poison_reg <= valid_reg[3] && read_reg[3] && any_double;
    end
  end

  always @(posedge clk) begin
    if (valid_reg[3] && read_reg[3]) begin
      rsp_data_reg <= slot_data;
    end
  end

  assign rsp_valid = rsp_valid_reg;
  assign rsp_data = rsp_data_reg;
  assign rsp_poison = rsp_poison_reg;
  assign inflight   = {2'b00, valid_reg[0]} + {2'b00, valid_reg[1]} + {2'b00, valid_reg[2]} +
      {2'b00, valid_reg[3]} + {2'b00, valid_reg[4]};

endmodule
