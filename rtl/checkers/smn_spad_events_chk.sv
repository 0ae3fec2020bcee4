`include "smn_defs.vh"

module smn_spad_events_chk #(
    parameter NUM_SRC = 8,
    parameter DEPTH = 8,
    parameter SEQ_W = 8,
    parameter [NUM_SRC*`SMN_UNIT_W-1:0] SRC_UNIT = {NUM_SRC{`SMN_UNIT_SPAD}},
    parameter [NUM_SRC*`SMN_CODE_W-1:0] SRC_CODE = {NUM_SRC{`SMN_EV_ECC_DOUBLE}}
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                  NUM_SRC-1:0] push,
    input logic [     NUM_SRC*`SMN_SPAD_AW-1:0] push_addr,
    input logic [  NUM_SRC*`SMN_SPAD_LANES-1:0] push_mask,
    input logic [                  NUM_SRC-1:0] push_carry,
    input logic [NUM_SRC*($clog2(DEPTH)+1)-1:0] count,
    input logic [                    SEQ_W-1:0] posted,
    input logic [                    SEQ_W-1:0] taken,
    input logic                                 ev_valid,
    input logic                                 ev_ready,
    input logic [              `SMN_CODE_W-1:0] ev_code,
    input logic [              `SMN_UNIT_W-1:0] ev_unit,
    input logic [              `SMN_AXI_AW-1:0] ev_addr
);

  localparam SAW = `SMN_SPAD_AW;
  localparam LANES = `SMN_SPAD_LANES;
  localparam EVENT_W = `SMN_CODE_W + `SMN_UNIT_W + `SMN_AXI_AW;
  localparam CAPACITY = (NUM_SRC * DEPTH + 1) * LANES;

  wire take = ev_valid && ev_ready;

  // byte address of the word in a lane of a request; a lane past lane 7
  // lies in the next row, or in row 0 of the next group if the request
  // carried
  function automatic logic [SAW-1:0] word_address(input logic [SAW-1:0] base, input logic carry, input int lane);
    logic [SAW-1:0] word;
    word = base + SAW'(8 * lane);
    if (carry && int'(base[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB]) + lane >= LANES) begin
      word[SAW-1:`SMN_SPAD_GROUP_LSB] = base[SAW-1:`SMN_SPAD_GROUP_LSB] + 1'b1;
      word[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] = '0;
    end
    return word;
  endfunction

  // reference list of words, one event each, with the last word of every
  // entry marked; lower sources first within a cycle, lowest address first
  logic [EVENT_W-1:0] model_reg         [CAPACITY];
  logic               model_last_reg    [CAPACITY];
  int                 model_count_reg;
  int                 model_entries_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_reg   <= 0;
      model_entries_reg <= 0;
    end else begin
      logic [EVENT_W-1:0] list[CAPACITY+NUM_SRC*LANES];
      logic list_last[CAPACITY+NUM_SRC*LANES];
      int length;
      int entries;
      int final_lane;
      length  = 0;
      entries = model_entries_reg;
      for (int index = 0; index < model_count_reg; index++) begin
        if (take && index == 0) begin
          if (model_last_reg[0]) entries--;
        end else begin
          list[length] = model_reg[index];
          list_last[length] = model_last_reg[index];
          length++;
        end
      end
      for (int source = 0; source < NUM_SRC; source++) begin
        if (push[source]) begin
          final_lane = 0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (push_mask[source*LANES+lane]) final_lane = lane;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            if (push_mask[source*LANES+lane]) begin
              list[length] = {
                SRC_CODE[source*`SMN_CODE_W+:`SMN_CODE_W],
                SRC_UNIT[source*`SMN_UNIT_W+:`SMN_UNIT_W],
                {(`SMN_AXI_AW - SAW) {1'b0}},
                word_address(push_addr[source*SAW+:SAW], push_carry[source], lane)
              };
              list_last[length] = lane == final_lane;
              length++;
            end
          end
          entries++;
        end
      end
      for (int index = 0; index < CAPACITY; index++) begin
        if (index < length) begin
          model_reg[index] <= list[index];
          model_last_reg[index] <= list_last[index];
        end
      end
      model_count_reg   <= length;
      model_entries_reg <= entries;
    end
  end

  // an entry holds at least one word
  logic mask_missing;
  always_comb begin
    mask_missing = 1'b0;
    for (int source = 0; source < NUM_SRC; source++) begin
      if (push[source] && push_mask[source*LANES+:LANES] == '0) mask_missing = 1'b1;
    end
  end

  a_events_push_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_missing);

  // posted and taken count entries, an entry being taken with its last word
  a_events_counted :
  assert property (@(posedge clk) disable iff (!rst_n) posted - taken == SEQ_W'(model_entries_reg));

  // nothing lost or duplicated, oldest first
  a_events_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> model_count_reg != 0 && {ev_code, ev_unit, ev_addr} == model_reg[0]);

  // a queued event reaches the output register as soon as it is free
  a_events_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ev_valid || ev_ready) && count != '0 |=> ev_valid);

  c_events_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) model_entries_reg >= 3);

  c_events_words :
  cover property (@(posedge clk) disable iff (!rst_n) model_count_reg >= 2 * LANES);

endmodule

bind smn_spad_events smn_spad_events_chk #(
    .NUM_SRC (NUM_SRC),
    .DEPTH   (DEPTH),
    .SEQ_W   (SEQ_W),
    .SRC_UNIT(SRC_UNIT),
    .SRC_CODE(SRC_CODE)
) u_events_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_addr (push_addr),
    .push_mask (push_mask),
    .push_carry(push_carry),
    .count     (count),
    .posted    (posted),
    .taken     (taken),
    .ev_valid  (ev_valid),
    .ev_ready  (ev_ready),
    .ev_code   (ev_code),
    .ev_unit   (ev_unit),
    .ev_addr   (ev_addr)
);
