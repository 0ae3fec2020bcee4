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
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  sweep_done,
    input logic [                 NUM_PORTS-1:0] port_valid,
    input logic [                 NUM_PORTS-1:0] port_write,
    input logic [                 NUM_PORTS-1:0] port_wide,
    input logic [    NUM_PORTS*`SMN_SPAD_AW-1:0] port_addr,
    input logic [                 NUM_PORTS-1:0] port_eligible,
    input logic [                 NUM_PORTS-1:0] port_grant,
    input logic [NUM_PORTS*`SMN_SPAD_GROUPS-1:0] group_grant,
    input logic [ NUM_PORTS*`SMN_SPAD_LANES-1:0] port_lanes,
    input logic [                 NUM_PORTS-1:0] port_carry,
    input logic [         NUM_PORTS*WSTRB_W-1:0] port_wstrb,
    input logic [           NUM_PORTS*BANKS-1:0] port_banks,
    // the write-only ports raise no events
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                 NUM_PORTS-1:0] port_param,
    input logic [               NUM_PORTS*3-1:0] port_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                     BANKS-1:0] bank_double,
    input logic                                  param_double,
    input logic [                   NUM_SRC-1:0] ev_push,
    input logic [      NUM_SRC*`SMN_SPAD_AW-1:0] ev_push_addr,
    input logic [   NUM_SRC*`SMN_SPAD_LANES-1:0] ev_push_mask,
    input logic [                   NUM_SRC-1:0] ev_push_carry,
    input logic [       NUM_SRC*EVQ_COUNT_W-1:0] evq_count,
    input logic                                  scrub_grant,
    input logic [                 NUM_PORTS-1:0] param_grant,
    input logic [                          15:0] corr_pending_reg,
    input logic                                  ev_valid,
    input logic                                  ev_ready,
    input logic [               `SMN_CODE_W-1:0] ev_code,
    input logic [               `SMN_UNIT_W-1:0] ev_unit,
    input logic [               `SMN_AXI_AW-1:0] ev_addr,
    input logic [                           4:0] wack,
    input logic [                          19:0] wack_outstanding
);

  localparam GROUPS = `SMN_SPAD_GROUPS;
  localparam LANES = `SMN_SPAD_LANES;
  localparam SAW = `SMN_SPAD_AW;

  // a waiting requester is reserved for at most eight others ahead of it,
  // one cycle each, and only the three ports that merge can hold its banks
  // busy, three cycles each; its own reservation adds a cycle
  localparam ARB_BOUND = 32;

  // the ports that may merge (rqw, smx and lnm), which that bound counts
  localparam [NUM_PORTS-1:0] MERGE_PORTS = 9'b0_0011_1000;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic [SAW-1:0] addr;
      logic [10:0] row;
      logic [2:0] group;
      logic wraps_used;
      logic [GROUPS-1:0] groups_used;
      logic [5:0] wait_count;
      logic held_reg;
      logic [SAW-1:0] held_addr_reg;
      logic [1:0] held_kind_reg;

      assign addr = port_addr[port*SAW+:SAW];
      assign row = addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB];
      assign group = addr[`SMN_SPAD_GROUP_MSB:`SMN_SPAD_GROUP_LSB];
      assign wraps_used = |(port_lanes[port*LANES+:LANES] &
                            ~(8'hff << addr[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB]));

      // requests
      a_ready_needs_valid :
      assert property (@(posedge clk) disable iff (!rst_n) port_grant[port] |-> port_valid[port]);

      a_no_ready_before_sweep :
      assert property (@(posedge clk) port_grant[port] |-> sweep_done && rst_n);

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
      cover property (@(posedge clk) disable iff (!rst_n) port_grant[port] && port_carry[port]);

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

      // a waiting request stays as it is; requesters withdraw one when the
      // engine aborts, which the scratchpad does not see, and a withdrawn
      // request leaves its reservation unused
      always_ff @(posedge clk) begin
        held_reg <= rst_n && port_valid[port] && !port_grant[port];
        held_addr_reg <= addr;
        held_kind_reg <= {port_write[port], port_wide[port]};
      end

      a_request_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_reg && port_valid[port] |-> (addr == held_addr_reg) &&
          ({port_write[port], port_wide[port]} == held_kind_reg));

      c_request_withdrawn :
      cover property (@(posedge clk) disable iff (!rst_n) held_reg && !port_valid[port]);

      // starvation bound
      always_ff @(posedge clk) begin
        if (!rst_n || !port_eligible[port] || port_grant[port]) begin
          wait_count <= '0;
        end else begin
          wait_count <= wait_count + 1'b1;
        end
      end

      a_starvation :
      assert property (@(posedge clk) disable iff (!rst_n) wait_count < ARB_BOUND);

      for (genvar target = 0; target < GROUPS; target++) begin : g_target
        assign groups_used[target] = |port_banks[(port*GROUPS+target)*LANES+:LANES];
      end

      a_one_target :
      assert property (@(posedge clk) disable iff (!rst_n) port_carry[port] ? $countones(
          group_grant[port*GROUPS+:GROUPS]
      ) <= 2 && !param_grant[port] : $onehot0(
          {group_grant[port*GROUPS+:GROUPS], param_grant[port]}
      ));

      a_grant_groups :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_grant[port] && !param_grant[port] |-> (groups_used & ~group_grant[port*GROUPS+:GROUPS]) == '0);

      c_waited_long :
      cover property (@(posedge clk) disable iff (!rst_n) wait_count == 6'd8);
    end
  endgenerate

  // bank ownership
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      logic [LANES-1:0] owners[NUM_PORTS];
      logic [LANES-1:0] overlap;
      logic [NUM_PORTS-1:0] owners_any;

      always_comb begin
        logic [LANES-1:0] seen;
        seen = '0;
        overlap = '0;
        for (int index = 0; index < NUM_PORTS; index++) begin
          owners[index] = port_grant[index] ? port_banks[(index*GROUPS+group)*LANES+:LANES] : '0;
          owners_any[index] = group_grant[index*GROUPS+group];
          overlap |= seen & owners[index];
          seen |= owners[index];
        end
      end

      a_one_owner_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) overlap == '0);

      c_group_shared :
      cover property (@(posedge clk) disable iff (!rst_n) $countones(owners_any) >= 2);
    end
  endgenerate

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
      logic [      3:0] granted_reg;
      logic [      3:0] param_reg;
      logic [     11:0] lane_reg;
      logic [BANKS-1:0] banks_reg   [4];
      logic [LANES-1:0] bad;
      logic [LANES-1:0] bad_reg;
      logic             found_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          granted_reg <= '0;
        end else begin
          granted_reg <= {granted_reg[2:0], port_grant[source] && !port_write[source]};
        end
        param_reg <= {param_reg[2:0], port_param[source]};
        lane_reg <= {lane_reg[8:0], port_lane[source*3+:3]};
        banks_reg[0] <= port_banks[source*BANKS+:BANKS];
        banks_reg[1] <= banks_reg[0];
        banks_reg[2] <= banks_reg[1];
        banks_reg[3] <= banks_reg[2];
      end

      // a lane of a carried window reads its bank in the next group
      always_comb begin
        logic [2:0] lane;
        for (int slot = 0; slot < LANES; slot++) begin
          lane = lane_reg[11:9] + 3'(slot);
          bad[slot] = param_reg[3] && (slot == 0) && param_double;
          for (int target = 0; target < GROUPS; target++) begin
            bad[slot] |= banks_reg[3][target*LANES+int'(lane)] &&
                bank_double[target*LANES+int'(lane)];
          end
        end
      end

      // the event is posted in the cycle after the check stage
      always_ff @(posedge clk) begin
        found_reg <= rst_n && granted_reg[3] && (bad != '0);
        bad_reg   <= bad;
      end

      a_read_error_queued :
      assert property (@(posedge clk) disable iff (!rst_n)
          found_reg |-> ev_push[source] && (ev_push_mask[source*LANES+:LANES] == bad_reg));

      c_read_errors_queued :
      cover property (@(posedge clk) disable iff (!rst_n) granted_reg[3] && ($countones(bad) >= 2));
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
          wack_outstanding[writer*4+:4]
      ) != 4'd0);

      a_wack_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) wack_outstanding[writer*4+:4] <= 4'd8);
    end
  endgenerate

  a_corr_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) corr_pending_reg != 16'hffff);

  a_sweep_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done);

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
    .port_eligible   (port_eligible),
    .port_grant      (port_grant),
    .group_grant     (group_grant),
    .port_lanes      (port_lanes),
    .port_carry      (port_carry),
    .port_wstrb      (port_wstrb),
    .port_banks      (port_banks),
    .port_param      (port_param),
    .port_lane       (port_lane),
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
    .wack_outstanding(wack_outstanding)
);
