`include "smn_defs.vh"

module smn_spad_events_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       grant,
    input logic [7:0] lane_double,
    input logic       scrub_push,
    input logic [5:0] push_lane,
    input logic [3:0] push_words,
    input logic [1:0] push_carry,
    input logic       ev_ready,
    input logic       watch,
    input logic       watch_source
);

  localparam NUM_SRC = 2;
  localparam DEPTH = 2;
  localparam SPAD_DEPTH = 256;
  localparam SEQ_W = 3;
  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam SAW = `SMN_SPAD_AW;
  localparam LANES = `SMN_SPAD_LANES;
  localparam UNIT_W = `SMN_UNIT_W;

  // distinct units tell the sources apart at the output
  localparam [NUM_SRC*UNIT_W-1:0] SRC_UNIT = {`SMN_UNIT_SCRUBBER, `SMN_UNIT_ARRAY};
  localparam [NUM_SRC*`SMN_CODE_W-1:0] SRC_CODE = {
    `SMN_EV_SCRUB_DOUBLE, `SMN_EV_ECC_DOUBLE
  };

  logic [        NUM_SRC-1:0] push;
  logic                       port_push;
  logic [                2:0] inflight_next;
  logic                       room;
  logic [NUM_SRC*COUNT_W-1:0] count_next;
  logic [    NUM_SRC*SAW-1:0] push_addr;
  logic [  NUM_SRC*LANES-1:0] push_mask;
  logic [NUM_SRC*COUNT_W-1:0] count;
  logic [          SEQ_W-1:0] posted;
  logic [          SEQ_W-1:0] taken;
  logic                       ev_valid;
  logic [    `SMN_CODE_W-1:0] ev_code;
  logic [         UNIT_W-1:0] ev_unit;
  logic [    `SMN_AXI_AW-1:0] ev_addr;

  smn_spad_events #(
      .NUM_SRC (NUM_SRC),
      .DEPTH   (DEPTH),
      .SEQ_W   (SEQ_W),
      .SRC_UNIT(SRC_UNIT),
      .SRC_CODE(SRC_CODE)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_addr (push_addr),
      .push_mask (push_mask),
      .push_carry(push_carry),
      .count     (count),
      .count_next(count_next),
      .posted    (posted),
      .taken     (taken),
      .ev_valid  (ev_valid),
      .ev_ready  (ev_ready),
      .ev_code   (ev_code),
      .ev_unit   (ev_unit),
      .ev_addr   (ev_addr)
  );

  // The first source is a read port, which pushes an entry four cycles
  // after a grant whose words found double-bit errors, and is granted only
  // with room. The second stands for the scrubber, which pushes only with
  // room in its queue.
  logic                       rsp_valid;
  logic [              255:0] rsp_data;
  logic                       rsp_poison;
  logic [                2:0] inflight;
  logic [            SAW-1:0] port_addr;
  logic [          LANES-1:0] port_mask;
  logic                       port_carry;

  smn_spad_port #(
      .DATA_W(256),
      .READS (1),
      .WRITES(0),
      .SHAPED(1)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (grant),
      .request_read (1'b1),
      .request_slots(4'hf),
      .request_param(1'b0),
      .request_group(3'd0),
      .request_carry(1'b0),
      .request_lane (3'd0),
      .request_row  (11'd0),
      .bank_data    ('0),
      .bank_double  ({`SMN_SPAD_GROUPS{lane_double}}),
      .param_data   (64'd0),
      .param_double (1'b0),
      .rsp_valid    (rsp_valid),
      .rsp_data     (rsp_data),
      .rsp_poison   (rsp_poison),
      .inflight     (inflight),
      .inflight_next(inflight_next),
      .ev_push      (port_push),
      .ev_addr      (port_addr),
      .ev_mask      (port_mask),
      .ev_carry     (port_carry)
  );

  smn_spad_room #(
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_room (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_next   (count_next[0+:COUNT_W]),
      .inflight_next(inflight_next),
      .other_room   (1'b1),
      .room         (room)
  );

  assign push = {scrub_push, port_push};

  // reset first
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // entries start in the last row of group 0, so that an entry that starts
  // at lane 7 carries into the next group, and hold lanes 0 and 1 only; the
  // other address and mask bits are tied rather than assumed
  genvar source;
  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_room
      assign push_addr[source*SAW+:SAW] = {
        {(SAW - `SMN_SPAD_ROW_MSB - 1) {1'b0}}, 11'(SPAD_DEPTH - 1), push_lane[source*3+:3], 3'b000
      };
      assign push_mask[source*LANES+:LANES] = {{(LANES - 2) {1'b0}}, push_words[source*2+:2]};

      // at least one word, and carried when a word lies past lane 7; the
      // port may also carry an entry whose words stay in the row
      always_ff @(posedge clk) begin
        if (push[source]) begin
          assume (push_words[source*2+:2] != '0);
          if (push_lane[source*3+:3] == 3'd7 && push_words[source*2+1]) assume (push_carry[source]);
        end
      end
    end
  endgenerate

  // word address of a lane, carried past the last built row into row 0 of
  // the next group
  function automatic logic [SAW-1:0] word_address(input logic [SAW-1:0] base,
                                                  input logic [2:0] lane);
    logic [SAW-1:0] word;
    word = base + {lane, 3'b000};
    if (word[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] == SPAD_DEPTH) begin
      word[SAW-1:`SMN_SPAD_GROUP_LSB] = word[SAW-1:`SMN_SPAD_GROUP_LSB] + 1'b1;
      word[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] = '0;
    end
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (grant) assume (room && rst_n);
    if (scrub_push) assume (count[COUNT_W+:COUNT_W] < DEPTH);
  end

  wire              take = ev_valid && ev_ready;
  wire              queued = count != '0;
  wire  [SEQ_W-1:0] pushes = SEQ_W'(push[0]) + SEQ_W'(push[1]);

  // posted counts the entries pushed, taken those whose last word was taken
  logic             counted_reg;
  logic [SEQ_W-1:0] posted_next_reg;
  logic [SEQ_W-1:0] taken_last_reg;
  logic             take_last_reg;
  logic             free_queued_reg;

  always_ff @(posedge clk) begin
    counted_reg     <= rst_n;
    posted_next_reg <= posted + pushes;
    taken_last_reg  <= taken;
    take_last_reg   <= take;
    free_queued_reg <= rst_n && (!ev_valid || ev_ready) && queued;
  end

  // one watched entry, numbered as the entries are posted, lower sources
  // first within a cycle; it is at the head once taken reaches its number,
  // and its words go out lowest address first
  logic             armed_reg;
  logic [SEQ_W-1:0] watched_seq_reg;
  logic             watched_source_reg;
  logic [      2:0] watched_lane_reg;
  logic [      1:0] watched_left_reg;
  logic             checked_reg;
  logic             checked_last_reg;

  wire              watch_now = watch && push[watch_source];
  wire              at_head = armed_reg && taken == watched_seq_reg;
  wire  [      1:0] watched_after = watched_left_reg & (watched_left_reg - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_reg   <= 1'b0;
      checked_reg <= 1'b0;
    end else begin
      checked_reg      <= at_head && take;
      checked_last_reg <= watched_after == '0;
      if (armed_reg) begin
        if (at_head && take) begin
          watched_left_reg <= watched_after;
          if (watched_after == '0) armed_reg <= 1'b0;
        end
      end else if (watch_now) begin
        armed_reg          <= 1'b1;
        watched_seq_reg    <= posted + SEQ_W'(watch_source && push[0]);
        watched_source_reg <= watch_source;
        watched_lane_reg   <= push_lane[watch_source*3+:3];
        watched_left_reg   <= push_words[watch_source*2+:2];
      end
    end
  end

  wire [SAW-1:0] watched_word = word_address(
      {{(SAW - `SMN_SPAD_ROW_MSB - 1) {1'b0}}, 11'(SPAD_DEPTH - 1), watched_lane_reg, 3'b000},
      {2'b00, watched_left_reg[0] ? 1'b0 : 1'b1});
  wire [UNIT_W-1:0] watched_unit = SRC_UNIT[watched_source_reg*UNIT_W+:UNIT_W];
  wire [`SMN_CODE_W-1:0] watched_code = SRC_CODE[watched_source_reg*`SMN_CODE_W+:`SMN_CODE_W];
  wire [SEQ_W-1:0] held = posted - taken;

  always_ff @(posedge clk) begin
    if (!init_reg && rst_n && counted_reg) begin
      a_posted : assert (posted == posted_next_reg);
      a_taken :
      assert (taken == taken_last_reg || (take_last_reg && taken == taken_last_reg + 1'b1));
      a_taken_last : assert (!checked_reg || taken == taken_last_reg + SEQ_W'(checked_last_reg));
    end
    if (!init_reg && rst_n) begin
      a_none_invented : assert (!ev_valid || held != '0);
      a_oldest_first :
      assert (!(at_head && ev_valid) ||
          (ev_addr == {{(`SMN_AXI_AW - SAW){1'b0}}, watched_word} &&
           ev_unit == watched_unit && ev_code == watched_code));
      a_kept : assert (!armed_reg || watched_seq_reg - taken < held);
      a_no_stall : assert (!free_queued_reg || ev_valid);
      a_room_kept : assert (!port_push || count[0+:COUNT_W] < DEPTH);
    end
  end

endmodule
