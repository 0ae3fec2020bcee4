module smn_spad_grant_formal #(
    parameter ROOM_KEPT = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sweep_end,
    input logic [ 2:0] req_valid,
    input logic [ 2:0] req_param,
    input logic [47:0] req_banks,
    input logic [47:0] req_merge,
    input logic [ 2:0] port_room,
    input logic        scrub_req,
    input logic        scrub_fix
);

  localparam NUM_PORTS = 3;
  localparam GROUPS = 2;
  localparam LANES = 8;
  localparam BANKS = GROUPS * LANES;
  localparam ENTRY_W = 1 + 2 * BANKS;

  // Three ports that may all merge: a head has at most two heads ahead of
  // it, both read-modify-writes, and one more may hold its banks from
  // before, so it waits at most 3 + 3 * 2 + 2 cycles. A request behind
  // another head of its port waits for that one first, and one cycle more
  // when the port lost room while both waited.
  localparam HEAD_DERIVED = 3 + 3 * (NUM_PORTS - 1) + (NUM_PORTS - 1);
  localparam ENTRY_DERIVED = 2 * HEAD_DERIVED + 1;

  logic                         open_reg;
  logic                         open_now;
  logic                         open_next;
  logic [        NUM_PORTS-1:0] ready;
  logic [        NUM_PORTS-1:0] head_valid;
  logic [NUM_PORTS*ENTRY_W-1:0] head_entry;
  logic [      NUM_PORTS*2-1:0] count;
  logic [        NUM_PORTS-1:0] head_param;
  logic [  NUM_PORTS*BANKS-1:0] head_banks;
  logic [  NUM_PORTS*BANKS-1:0] head_merge;
  logic [        NUM_PORTS-1:0] port_hold;
  logic [        NUM_PORTS-1:0] port_grant;
  logic [        NUM_PORTS-1:0] param_grant;
  logic                         scrub_grant;
  logic [            BANKS-1:0] bank_busy;
  logic                         param_busy;

  // reset first
  logic                         init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_ff @(posedge clk) if (init_reg) assume (!rst_n);

  // ports open the cycle after the initialization sweep ends
  always_ff @(posedge clk) open_reg <= rst_n && (open_reg || sweep_end);
  assign open_now  = rst_n && open_reg;
  assign open_next = open_reg || sweep_end;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_buffer
      smn_spad_buffer #(
          .WIDTH(ENTRY_W)
      ) u_buffer (
          .clk(clk),
          .rst_n(rst_n),
          .open_next(open_next),
          .push_valid(req_valid[port]),
          .push_ready(ready[port]),
          .push_entry({
            req_merge[port*BANKS+:BANKS], req_banks[port*BANKS+:BANKS], req_param[port]
          }),
          .pop(port_grant[port]),
          .head_valid(head_valid[port]),
          .head_entry(head_entry[port*ENTRY_W+:ENTRY_W]),
          .count(count[port*2+:2])
      );

      assign head_param[port] = head_entry[port*ENTRY_W];
      assign head_banks[port*BANKS+:BANKS] = head_entry[port*ENTRY_W+1+:BANKS];
      assign head_merge[port*BANKS+:BANKS] = head_entry[port*ENTRY_W+1+BANKS+:BANKS];
    end
  endgenerate

  assign port_hold = head_valid & port_room & {NUM_PORTS{open_now}};

  smn_spad_grant #(
      .NUM_PORTS(NUM_PORTS),
      .GROUPS   (GROUPS),
      .LANES    (LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_hold  (port_hold),
      .port_param (head_param),
      .port_banks (head_banks),
      .bank_busy  (bank_busy),
      .param_busy (param_busy),
      .scrub_req  (scrub_req),
      .port_grant (port_grant),
      .param_grant(param_grant),
      .scrub_grant(scrub_grant)
  );

  // A read-modify-write granted now holds its banks for the next three
  // cycles, as the bank controllers report them.
  logic [BANKS-1:0] merge_now;
  logic             param_merge_now;
  logic [BANKS-1:0] merge1_reg;
  logic [BANKS-1:0] merge2_reg;
  logic [BANKS-1:0] merge3_reg;
  logic             param_merge1_reg;
  logic             param_merge2_reg;
  logic             param_merge3_reg;

  always_comb begin
    merge_now = '0;
    param_merge_now = scrub_grant && scrub_fix;
    for (int index = 0; index < NUM_PORTS; index++) begin
      if (port_grant[index] && !head_param[index]) merge_now |= head_merge[index*BANKS+:BANKS];
      if (param_grant[index] && head_merge[index*BANKS+:BANKS] != '0) param_merge_now = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge1_reg       <= '0;
      merge2_reg       <= '0;
      merge3_reg       <= '0;
      param_merge1_reg <= 1'b0;
      param_merge2_reg <= 1'b0;
      param_merge3_reg <= 1'b0;
    end else begin
      merge1_reg       <= merge_now;
      merge2_reg       <= merge1_reg;
      merge3_reg       <= merge2_reg;
      param_merge1_reg <= param_merge_now;
      param_merge2_reg <= param_merge1_reg;
      param_merge3_reg <= param_merge2_reg;
    end
  end

  assign bank_busy  = merge1_reg | merge2_reg | merge3_reg;
  assign param_busy = param_merge1_reg || param_merge2_reg || param_merge3_reg;

  // A requester holds a request unchanged until it is accepted. A
  // parameter-store request uses no bank, and merged lanes are lanes of the
  // request. Without ROOM_KEPT the room of every port may change in any
  // cycle.
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      logic held_reg;
      logic [ENTRY_W-1:0] held_request_reg;
      logic [5:0] head_wait_reg;
      logic [5:0] head_age_reg;
      logic [5:0] tail_age_reg;
      wire [ENTRY_W-1:0] request = {
        req_merge[port*BANKS+:BANKS], req_banks[port*BANKS+:BANKS], req_param[port]
      };
      wire [1:0] fill = count[port*2+:2];

      always_ff @(posedge clk) begin
        held_reg <= rst_n && req_valid[port] && !ready[port];
        held_request_reg <= request;
      end

      always_ff @(posedge clk) begin
        if (held_reg) assume (req_valid[port] && request == held_request_reg);
        if (ROOM_KEPT) assume (port_room[port]);
        assume ((req_merge[port*BANKS+:BANKS] & ~req_banks[port*BANKS+:BANKS]) == '0 ||
                req_param[port]);
        if (req_param[port]) assume (req_banks[port*BANKS+:BANKS] == '0);
      end

      // waits while eligible, at the head and from the cycle after the
      // handshake; a port without room starts both again
      always_ff @(posedge clk) begin
        if (!rst_n || !port_room[port] || !open_now) begin
          head_wait_reg <= '0;
          head_age_reg  <= '0;
          tail_age_reg  <= '0;
        end else begin
          if (!head_valid[port] || port_grant[port]) head_wait_reg <= '0;
          else if (head_wait_reg != 6'd63) head_wait_reg <= head_wait_reg + 1'b1;
          if (port_grant[port]) begin
            head_age_reg <= (fill == 2'd2) ? tail_age_reg + 1'b1 : '0;
            tail_age_reg <= '0;
          end else begin
            head_age_reg <= (fill == 2'd0) ? '0 : head_age_reg + 1'b1;
            tail_age_reg <= (fill == 2'd2) ? tail_age_reg + 1'b1 : '0;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!init_reg) begin
          a_head_in_time : assert (head_wait_reg <= HEAD_DERIVED);
          a_entry_in_time : assert (head_age_reg <= ENTRY_DERIVED && tail_age_reg <= ENTRY_DERIVED);
          a_ready_room : assert (!ready[port] || fill != 2'd2);
          // the tail entered while the head waited, so the wait of a
          // request behind another head is the sum of two head waits
          a_tail_behind :
          assert (fill == 2'd2 ? tail_age_reg <= head_wait_reg : tail_age_reg == '0);
          a_fill : assert (fill != 2'd3);
          a_empty : assert (fill != 2'd0 || (head_age_reg == '0 && head_wait_reg == '0));
          a_head_age : assert (head_age_reg <= head_wait_reg + HEAD_DERIVED + 1);
        end
      end
    end
  endgenerate

  // The age order of each arbiter is a strict order, and a head that is
  // older than another has waited at least as long. These hold in every
  // reachable state and let the induction start only from such states.
  wire [NUM_PORTS*NUM_PORTS-1:0] bank_older = dut.u_arb.older_reg;
  wire [NUM_PORTS*NUM_PORTS-1:0] param_older = dut.u_param_arb.older_reg;
  wire [NUM_PORTS-1:0] bank_waits = port_hold & ~head_param;
  wire [NUM_PORTS-1:0] param_waits = port_hold & head_param;
  logic [5:0] waited[NUM_PORTS];

  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_waited
    assign waited[index] = g_port[index].head_wait_reg;
  end

  always_ff @(posedge clk) begin
    if (!init_reg && rst_n) begin
      for (int first = 0; first < NUM_PORTS; first++) begin
        for (int second = 0; second < NUM_PORTS; second++) begin
          if (first != second) begin
            assert (bank_older[first*NUM_PORTS+second] != bank_older[second*NUM_PORTS+first]);
            assert (param_older[first*NUM_PORTS+second] != param_older[second*NUM_PORTS+first]);
            assert (!(bank_waits[first] && bank_waits[second] && bank_older[first*NUM_PORTS+second]) ||
                waited[first] >= waited[second]);
            assert (!(param_waits[first] && param_waits[second] && param_older[first*NUM_PORTS+second]) ||
                waited[first] >= waited[second]);
            for (int third = 0; third < NUM_PORTS; third++) begin
              if (third != first && third != second) begin
                assert (!(bank_older[first*NUM_PORTS+second] && bank_older[second*NUM_PORTS+third]) ||
                    bank_older[first*NUM_PORTS+third]);
                assert (!(param_older[first*NUM_PORTS+second] && param_older[second*NUM_PORTS+third]) ||
                    param_older[first*NUM_PORTS+third]);
              end
            end
          end
        end
      end
    end
  end

  // every bank and the parameter store have one owner in a cycle, never a
  // busy one
  wire  [NUM_PORTS:0] param_owners = {param_grant, scrub_grant};

  logic [  BANKS-1:0] seen;
  logic [  BANKS-1:0] overlap;

  always_comb begin
    seen = '0;
    overlap = '0;
    for (int index = 0; index < NUM_PORTS; index++) begin
      if (port_grant[index] && !head_param[index]) begin
        overlap |= seen & head_banks[index*BANKS+:BANKS];
        seen |= head_banks[index*BANKS+:BANKS];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_reg) begin
      a_granted_head : assert ((port_grant & ~port_hold) == '0);
      a_one_owner : assert (overlap == '0);
      a_not_held : assert ((seen & bank_busy) == '0);
      a_param_one_owner : assert ((param_owners & (param_owners - 1'b1)) == '0);
      a_param_not_held : assert (!(|param_grant || scrub_grant) || !param_busy);
    end
  end

endmodule
