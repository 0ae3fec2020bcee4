`include "smn_defs.vh"

module smn_spad_chk #(
    parameter SPAD_DEPTH = 2048,
    parameter NUM_PORTS  = 9,
    parameter NUM_SRC    = 8,
    parameter EVQ_DEPTH  = 8,
    parameter EVQ_COUNT_W = 4,
    parameter BANKS = `SMN_SPAD_GROUPS * `SMN_SPAD_LANES,
    parameter WSTRB_W = `SMN_SPAD_LANES * 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 sweep_done,
    input logic [                NUM_PORTS-1:0] port_valid,
    input logic [                NUM_PORTS-1:0] port_write,
    input logic [                NUM_PORTS-1:0] port_wide,
    input logic [   NUM_PORTS*`SMN_SPAD_AW-1:0] port_addr,
    input logic [                NUM_PORTS-1:0] port_ready,
    input logic [              NUM_PORTS*2-1:0] buffer_count,
    input logic [                NUM_PORTS-1:0] head_valid,
    input logic [                NUM_PORTS-1:0] head_param,
    input logic [          NUM_PORTS*BANKS-1:0] head_banks,
    input logic [                NUM_PORTS-1:0] port_room,
    input logic [                NUM_PORTS-1:0] port_grant,
    input logic [NUM_PORTS*`SMN_SPAD_LANES-1:0] port_lanes,
    input logic [                NUM_PORTS-1:0] port_carry,
    input logic [        NUM_PORTS*WSTRB_W-1:0] port_wstrb,
    input logic                                 idle,
    // the write-only ports raise no events, and only the tile loader's
    // lane enables are listed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                NUM_PORTS-1:0] head_write,
    input logic [              NUM_PORTS*3-1:0] head_start,
    input logic [NUM_PORTS*`SMN_SPAD_LANES-1:0] port_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                    BANKS-1:0] bank_double,
    input logic                                 param_double,
    input logic [                  NUM_SRC-1:0] ev_push,
    input logic [     NUM_SRC*`SMN_SPAD_AW-1:0] ev_push_addr,
    input logic [  NUM_SRC*`SMN_SPAD_LANES-1:0] ev_push_mask,
    input logic [                  NUM_SRC-1:0] ev_push_carry,
    input logic [      NUM_SRC*EVQ_COUNT_W-1:0] evq_count,
    input logic                                 scrub_grant,
    input logic [                NUM_PORTS-1:0] param_grant,
    input logic [                         15:0] corr_pending_reg,
    input logic                                 ev_valid,
    input logic                                 ev_ready,
    input logic [              `SMN_CODE_W-1:0] ev_code,
    input logic [              `SMN_UNIT_W-1:0] ev_unit,
    input logic [              `SMN_AXI_AW-1:0] ev_addr,
    input logic [                          4:0] wack,
    input logic [                         19:0] wack_outstanding,
    input logic                                 dmaw_wack
);

  localparam GROUPS = `SMN_SPAD_GROUPS;
  localparam LANES = `SMN_SPAD_LANES;
  localparam SAW = `SMN_SPAD_AW;

  // A head waits at most 3 + 3m + n cycles while eligible, with n heads
  // ahead of it and m of those read-modify-writes: eight and three here.
  // A request behind another head of its port waits for that one as well,
  // and one cycle more when its port lost room while both waited.
  localparam HEAD_BOUND = 20;
  localparam ENTRY_BOUND = 2 * HEAD_BOUND + 1;

  // the ports that may merge (rqw, smx and lnm), which that bound counts
  localparam [NUM_PORTS-1:0] MERGE_PORTS = 9'b0_0011_1000;

  wire [NUM_PORTS-1:0] accept = port_valid & port_ready;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic [SAW-1:0] addr;
      logic [10:0] row;
      logic [2:0] group;
      logic wraps_used;
      logic [5:0] head_wait_reg;
      logic [5:0] head_age_reg;
      logic [5:0] tail_age_reg;
      logic held_reg;
      logic [SAW-1:0] held_addr_reg;
      logic [1:0] held_kind_reg;
      logic [1:0] count;

      assign addr = port_addr[port*SAW+:SAW];
      assign row = addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB];
      assign group = addr[`SMN_SPAD_GROUP_MSB:`SMN_SPAD_GROUP_LSB];
      assign wraps_used = |(port_lanes[port*LANES+:LANES] &
                            ~(8'hff << addr[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB]));
      assign count = buffer_count[port*2+:2];

      // ready promises room for whatever arrives
      a_ready_room :
      assert property (@(posedge clk) disable iff (!rst_n) port_ready[port] |-> count != 2'd2);

      a_no_ready_before_sweep :
      assert property (@(posedge clk) disable iff (!rst_n) port_ready[port] |-> sweep_done);

      a_grant_head :
      assert property (@(posedge clk) disable iff (!rst_n) port_grant[port] |-> head_valid[port] &&
          port_room[port] && sweep_done);

      logic [1:0] count_expected_reg;
      logic       counted_reg;

      always_ff @(posedge clk) begin
        count_expected_reg <= count + 2'(accept[port]) - 2'(port_grant[port]);
        counted_reg <= rst_n;
      end

      a_buffer_count :
      assert property (@(posedge clk) disable iff (!rst_n) counted_reg |-> count == count_expected_reg);

      a_word_aligned :
      assert property (@(posedge clk) disable iff (!rst_n) port_valid[port] |-> addr[2:0] == 3'd0);

      // only the lanes of the request count, and a window may wrap from the
      // last row of a group into row 0 of the next, but not past group 7
      a_row_exists :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_valid[port] && !addr[`SMN_SPAD_PARAM_BIT] |->
          (int'(row) < SPAD_DEPTH) && (!wraps_used || (int'(row) + 1 < SPAD_DEPTH) || (group != 3'd7)));

      a_carry_decode :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_valid[port] && !addr[`SMN_SPAD_PARAM_BIT] |->
          port_carry[port] == (wraps_used && (int'(row) + 1 == SPAD_DEPTH)));

      c_carry :
      cover property (@(posedge clk) disable iff (!rst_n) accept[port] && port_carry[port]);

      a_param_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_valid[port] && addr[`SMN_SPAD_PARAM_BIT] |->
          addr[`SMN_SPAD_GROUP_MSB:`SMN_PARAM_WORD_MSB+1] == '0);

      // every other port writes whole words or has no strobes
      if (!MERGE_PORTS[port]) begin : g_whole
        logic partial;

        always_comb begin
          logic [7:0] strobes;
          partial = 1'b0;
          for (int slot = 0; slot < LANES; slot++) begin
            strobes = port_wstrb[port*WSTRB_W+slot*8+:8];
            if (strobes != 8'h00 && strobes != 8'hff) partial = 1'b1;
          end
        end

        a_whole_words :
        assert property (@(posedge clk) disable iff (!rst_n) port_valid[port] && port_write[port] |-> !partial);

        a_no_strobes :
        assert property (@(posedge clk) disable iff (!rst_n)
            port_valid[port] && !port_write[port] |-> port_wstrb[port*WSTRB_W+:WSTRB_W] == '0);
      end

      // a waiting request stays as it is; requesters withdraw one that was
      // not accepted when the engine aborts
      always_ff @(posedge clk) begin
        held_reg <= rst_n && port_valid[port] && !port_ready[port];
        held_addr_reg <= addr;
        held_kind_reg <= {port_write[port], port_wide[port]};
      end

      a_request_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_reg && port_valid[port] |-> (addr == held_addr_reg) &&
          ({port_write[port], port_wide[port]} == held_kind_reg));

      c_request_withdrawn :
      cover property (@(posedge clk) disable iff (!rst_n) held_reg && !port_valid[port]);

      c_buffer_full :
      cover property (@(posedge clk) disable iff (!rst_n) count == 2'd2);

      // Wait bounds, from the cycle a request becomes the head and from the
      // cycle after its handshake. A port without room starts both again.
      always_ff @(posedge clk) begin
        if (!rst_n || !port_room[port] || !sweep_done) begin
          head_wait_reg <= '0;
          head_age_reg  <= '0;
          tail_age_reg  <= '0;
        end else begin
          if (!head_valid[port] || port_grant[port]) head_wait_reg <= '0;
          else head_wait_reg <= head_wait_reg + 1'b1;
          if (port_grant[port]) begin
            head_age_reg <= (count == 2'd2) ? tail_age_reg + 1'b1 : '0;
            tail_age_reg <= '0;
          end else begin
            head_age_reg <= (count == 2'd0) ? '0 : head_age_reg + 1'b1;
            tail_age_reg <= (count == 2'd2) ? tail_age_reg + 1'b1 : '0;
          end
        end
      end

      a_head_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) head_wait_reg <= HEAD_BOUND);

      a_entry_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_age_reg <= ENTRY_BOUND && tail_age_reg <= ENTRY_BOUND);

      c_waited_long :
      cover property (@(posedge clk) disable iff (!rst_n) head_age_reg >= 6'd8);

      c_tail_waited :
      cover property (@(posedge clk) disable iff (!rst_n) tail_age_reg >= 6'd4);
    end
  endgenerate

  // bank ownership
  logic [BANKS-1:0] owned;
  logic [BANKS-1:0] overlap;

  always_comb begin
    owned   = '0;
    overlap = '0;
    for (int index = 0; index < NUM_PORTS; index++) begin
      if (port_grant[index] && !head_param[index]) begin
        overlap |= owned & head_banks[index*BANKS+:BANKS];
        owned |= head_banks[index*BANKS+:BANKS];
      end
    end
  end

  a_one_owner_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) overlap == '0);

  c_banks_shared :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(port_grant & ~head_param) >= 3);

  // nothing buffered once idle
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> buffer_count == '0);

  a_param_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({param_grant, scrub_grant}));

  // event queues never overflow
  genvar source;
  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_source
      a_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_push[source] |-> evq_count[source*EVQ_COUNT_W+:EVQ_COUNT_W] < EVQ_DEPTH);

      a_entry_has_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_push[source] |-> ev_push_mask[source*LANES+:LANES] != '0);

      // an entry carries only from the last built row, and always when one
      // of its words lies past lane 7 there
      logic push_last_row;
      logic push_wraps;

      assign push_last_row = !ev_push_addr[source*SAW+`SMN_SPAD_PARAM_BIT] &&
          int'(ev_push_addr[source*SAW+`SMN_SPAD_ROW_LSB+:11]) + 1 == SPAD_DEPTH;
      assign push_wraps = |(ev_push_mask[source*LANES+:LANES] &
                            ~(8'hff >> ev_push_addr[source*SAW+`SMN_SPAD_LANE_LSB+:3]));

      a_entry_carry :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_push[source] |-> (ev_push_carry[source] ? push_last_row : !(push_last_row && push_wraps)));

      if (source < NUM_SRC - 1) begin : g_port_carry
        c_entry_carry :
        cover property (@(posedge clk) disable iff (!rst_n) ev_push[source] && ev_push_carry[source] && push_wraps);
      end

      c_entry_words :
      cover property (@(posedge clk) disable iff (!rst_n) ev_push[source] && $countones(
          ev_push_mask[source*LANES+:LANES]
      ) >= 2);

      c_queue_backlog :
      cover property (@(posedge clk) disable iff (!rst_n) evq_count[source*EVQ_COUNT_W+:EVQ_COUNT_W] >= 2);
    end
  endgenerate

  // every read that met a double-bit error is queued with exactly its bad words
  generate
    for (source = 0; source < NUM_SRC - 1; source = source + 1) begin : g_read_event
      logic [      2:0] granted_reg;
      logic [      2:0] param_reg;
      logic [      8:0] lane_reg;
      logic [BANKS-1:0] banks_reg   [3];
      logic [LANES-1:0] bad;
      logic [LANES-1:0] bad_reg;
      logic             found_reg;

      // the check stage is three cycles after the grant
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          granted_reg <= '0;
        end else begin
          granted_reg <= {granted_reg[1:0], port_grant[source] && !head_write[source]};
        end
        param_reg <= {param_reg[1:0], head_param[source]};
        lane_reg <= {lane_reg[5:0], head_param[source] ? 3'd0 : head_start[source*3+:3]};
        banks_reg[0] <= head_banks[source*BANKS+:BANKS];
        banks_reg[1] <= banks_reg[0];
        banks_reg[2] <= banks_reg[1];
      end

      // a lane of a carried window reads its bank in the next group
      always_comb begin
        logic [2:0] lane;
        for (int slot = 0; slot < LANES; slot++) begin
          lane = lane_reg[8:6] + 3'(slot);
          bad[slot] = param_reg[2] && (slot == 0) && param_double;
          for (int target = 0; target < GROUPS; target++) begin
            bad[slot] |= banks_reg[2][target*LANES+int'(lane)] &&
                bank_double[target*LANES+int'(lane)];
          end
        end
      end

      // the event is posted in the cycle after the check stage
      always_ff @(posedge clk) begin
        found_reg <= rst_n && granted_reg[2] && (bad != '0);
        bad_reg   <= bad;
      end

      a_read_error_queued :
      assert property (@(posedge clk) disable iff (!rst_n)
          found_reg |-> ev_push[source] && (ev_push_mask[source*LANES+:LANES] == bad_reg));

      c_read_errors_queued :
      cover property (@(posedge clk) disable iff (!rst_n) granted_reg[2] && ($countones(bad) >= 2));
    end
  endgenerate

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |->
      (ev_code == `SMN_EV_ECC_DOUBLE && ev_unit != `SMN_UNIT_SCRUBBER) ||
      (ev_code == `SMN_EV_SCRUB_DOUBLE && ev_unit == `SMN_UNIT_SCRUBBER));

  // an event stays on the port until it is taken
  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_code
  ) && $stable(
      ev_unit
  ) && $stable(
      ev_addr
  ));

  c_event_waits :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && !ev_ready);

  // acknowledgements only for accepted writes, and never more outstanding
  // than their queue holds
  genvar writer;
  generate
    for (writer = 0; writer < 5; writer = writer + 1) begin : g_wack
      a_wack_owed :
      assert property (@(posedge clk) disable iff (!rst_n) wack[writer] |-> $past(
          rst_n
      ) && ($past(
          wack_outstanding[writer*4+:4]
      ) != 4'd0));

      a_wack_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) wack_outstanding[writer*4+:4] <= 4'd8);
    end
  endgenerate

  a_corr_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) corr_pending_reg != 16'hffff);

  a_sweep_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done);

  // A tile read is never granted on a word that an accepted DMA write has
  // not yet been acknowledged for. The words of each request are listed
  // at its handshake, the DMA's until its acknowledgement and the tile
  // loader's until its grant.
  localparam P_TLD = 1;
  localparam P_DMAW = 7;

  function automatic logic [SAW-1:3] next_word(input logic [SAW-1:3] word);
    logic [SAW-1:3] after;
    after = word + 1'b1;
    if (!word[`SMN_SPAD_PARAM_BIT] && word[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB] == 3'd7 &&
        int'(word[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB]) + 1 == SPAD_DEPTH) begin
      after[SAW-1:`SMN_SPAD_GROUP_LSB] = word[SAW-1:`SMN_SPAD_GROUP_LSB] + 1'b1;
      after[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] = '0;
      after[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB] = '0;
    end
    return after;
  endfunction

  // words of a request, bit 0 of valid for the first
  typedef struct packed {
    logic [7:0] valid;
    logic [7:0][SAW-1:3] word;
  } words_t;

  function automatic words_t words_of(input logic [SAW-1:3] base, input logic [7:0] slots);
    words_t result;
    logic [SAW-1:3] word;
    word = base;
    for (int slot = 0; slot < 8; slot++) begin
      result.word[slot] = word;
      result.valid[slot] = slots[slot] && (!base[`SMN_SPAD_PARAM_BIT] || slot == 0);
      word = next_word(word);
    end
    return result;
  endfunction

  words_t tile_reads [$];
  words_t dma_writes [$];
  logic   tile_clash;

  always_comb begin
    tile_clash = 1'b0;
    if (port_grant[P_TLD] && tile_reads.size() != 0) begin
      foreach (dma_writes[index]) begin
        for (int slot = 0; slot < 8; slot++) begin
          for (int other = 0; other < 8; other++) begin
            if (tile_reads[0].valid[slot] && dma_writes[index].valid[other] &&
                tile_reads[0].word[slot] == dma_writes[index].word[other])
              tile_clash = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_reads.delete();
      dma_writes.delete();
    end else begin
      if (port_grant[P_TLD] && tile_reads.size() != 0) void'(tile_reads.pop_front());
      if (dmaw_wack && dma_writes.size() != 0) void'(dma_writes.pop_front());
      if (accept[P_TLD]) begin
        tile_reads.push_back(words_of(
                             port_addr[P_TLD*SAW+3+:SAW-3],
                             port_wide[P_TLD] ? port_enable[P_TLD*LANES+:LANES] :
                                      {4'h0, port_enable[P_TLD*LANES+:4]}
                             ));
      end
      if (accept[P_DMAW]) dma_writes.push_back(words_of(port_addr[P_DMAW*SAW+3+:SAW-3], 8'h0f));
    end
  end

  a_tile_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !tile_clash);

  c_tile_read_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n) port_grant[P_TLD] && dma_writes.size() != 0);

endmodule

bind smn_spad smn_spad_chk #(
    .SPAD_DEPTH(SPAD_DEPTH)
) u_spad_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sweep_done      (sweep_done),
    .port_valid      (port_valid),
    .port_write      (port_write),
    .port_wide       (port_wide),
    .port_addr       (port_addr),
    .port_ready      (port_ready),
    .buffer_count    (buffer_count),
    .head_valid      (head_valid),
    .head_write      (head_write),
    .head_param      (head_param),
    .head_start      (head_start),
    .head_banks      (head_banks),
    .port_room       (port_room),
    .port_grant      (port_grant),
    .port_lanes      (port_lanes),
    .port_enable     (port_enable),
    .port_carry      (port_carry),
    .port_wstrb      (port_wstrb),
    .idle            (idle),
    .bank_double     (bank_double),
    .param_double    (param_double),
    .ev_push         (ev_push),
    .ev_push_addr    (ev_push_addr),
    .ev_push_mask    (ev_push_mask),
    .ev_push_carry   (ev_push_carry),
    .evq_count       (evq_count),
    .scrub_grant     (scrub_grant),
    .param_grant     (param_grant),
    .corr_pending_reg(u_corr.corr_pending_reg),
    .ev_valid        (ev_valid),
    .ev_ready        (ev_ready),
    .ev_code         (ev_code),
    .ev_unit         (ev_unit),
    .ev_addr         (ev_addr),
    .wack            (wack),
    .wack_outstanding(wack_outstanding),
    .dmaw_wack       (dmaw_wack)
);
