`include "smn_defs.vh"

module smn_spad #(
    parameter SPAD_DEPTH = 2048
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       sweep_done,
    input  wire                       str_req_valid,
    output wire                       str_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] str_req_addr,
    input  wire [                3:0] str_req_lanes,
    output wire                       str_rsp_valid,
    output wire [    `SMN_AXI_DW-1:0] str_rsp_data,
    output wire                       str_rsp_poison,
    input  wire                       tld_req_valid,
    output wire                       tld_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] tld_req_addr,
    input  wire                       tld_req_wide,
    input  wire [                7:0] tld_req_lanes,
    output wire                       tld_rsp_valid,
    output wire [  2*`SMN_AXI_DW-1:0] tld_rsp_data,
    output wire                       tld_rsp_poison,
    input  wire                       rqr_req_valid,
    output wire                       rqr_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] rqr_req_addr,
    output wire                       rqr_rsp_valid,
    output wire [    `SMN_AXI_DW-1:0] rqr_rsp_data,
    output wire                       rqr_rsp_poison,
    input  wire                       rqw_req_valid,
    output wire                       rqw_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] rqw_req_addr,
    input  wire [  2*`SMN_AXI_DW-1:0] rqw_req_wdata,
    input  wire [2*`SMN_AXI_DW/8-1:0] rqw_req_wstrb,
    output wire                       rqw_wack,
    input  wire                       smx_req_valid,
    output wire                       smx_req_ready,
    input  wire                       smx_req_write,
    input  wire [   `SMN_SPAD_AW-1:0] smx_req_addr,
    input  wire [    `SMN_AXI_DW-1:0] smx_req_wdata,
    input  wire [  `SMN_AXI_DW/8-1:0] smx_req_wstrb,
    output wire                       smx_rsp_valid,
    output wire [    `SMN_AXI_DW-1:0] smx_rsp_data,
    output wire                       smx_rsp_poison,
    output wire                       smx_wack,
    input  wire                       lnm_req_valid,
    output wire                       lnm_req_ready,
    input  wire                       lnm_req_write,
    input  wire [   `SMN_SPAD_AW-1:0] lnm_req_addr,
    input  wire [  2*`SMN_AXI_DW-1:0] lnm_req_wdata,
    input  wire [2*`SMN_AXI_DW/8-1:0] lnm_req_wstrb,
    output wire                       lnm_rsp_valid,
    output wire [  2*`SMN_AXI_DW-1:0] lnm_rsp_data,
    output wire                       lnm_rsp_poison,
    output wire                       lnm_wack,
    input  wire                       dmaw_req_valid,
    output wire                       dmaw_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] dmaw_req_addr,
    input  wire [    `SMN_AXI_DW-1:0] dmaw_req_wdata,
    output wire                       dmaw_wack,
    input  wire                       dmar_req_valid,
    output wire                       dmar_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] dmar_req_addr,
    output wire                       dmar_rsp_valid,
    output wire [    `SMN_AXI_DW-1:0] dmar_rsp_data,
    output wire                       dmar_rsp_poison,
    input  wire                       erw_req_valid,
    output wire                       erw_req_ready,
    input  wire [   `SMN_SPAD_AW-1:0] erw_req_addr,
    output wire [                3:0] ecc_corr_inc,
    output wire [   `SMN_SPAD_AW-1:0] ecc_corr_addr,
    output wire                       ev_valid,
    input  wire                       ev_ready,
    output wire [    `SMN_CODE_W-1:0] ev_code,
    output wire [    `SMN_UNIT_W-1:0] ev_unit,
    output wire [    `SMN_AXI_AW-1:0] ev_addr,
    output wire                       idle
);

  localparam SAW = `SMN_SPAD_AW;
  localparam GROUPS = `SMN_SPAD_GROUPS;
  localparam LANES = `SMN_SPAD_LANES;
  localparam BANKS = GROUPS * LANES;
  localparam WORD_W = `SMN_SPAD_WORD_W;
  localparam WIDE_W = 2 * `SMN_AXI_DW;
  localparam ROW_W = $clog2(SPAD_DEPTH);
  localparam [10:0] LAST_ROW = SPAD_DEPTH[10:0] - 11'd1;
  localparam PARAM_ROW_W = $clog2(`SMN_PARAM_DEPTH);
  localparam SWEEP_LAST = `SMN_PARAM_DEPTH - 1;

  // requesters, in arbitration and event-source order
  localparam NUM_PORTS = 9;
  localparam P_STR = 0;
  localparam P_TLD = 1;
  localparam P_RQR = 2;
  localparam P_RQW = 3;
  localparam P_SMX = 4;
  localparam P_LNM = 5;
  localparam P_DMAR = 6;
  localparam P_DMAW = 7;
  localparam P_ERW = 8;
  localparam [NUM_PORTS-1:0] WRITE_PORTS = 9'b1_1011_1000;
  localparam [NUM_PORTS-1:0] READ_PORTS = 9'b0_0111_0111;
  localparam [NUM_PORTS-1:0] WORD_PORTS = 9'b1_0000_0000;
  localparam [NUM_PORTS-1:0] WIDE_PORTS = 9'b0_0010_1010;
  // ports with byte strobes, which alone can merge, and ports whose slots
  // come from strobes or lane enables rather than from the parameter flag
  localparam [NUM_PORTS-1:0] MERGE_PORTS = 9'b0_0011_1000;
  localparam [NUM_PORTS-1:0] SHAPED_PORTS = 9'b0_0011_1011;
  localparam NUM_SRC = 8;
  localparam SRC_SCRUB = 7;
  localparam EVQ_DEPTH = 8;
  localparam EVQ_COUNT_W = 4;

  // write acknowledgements
  localparam NUM_WACK = 5;
  localparam WACK_DEPTH = 8;
  localparam WACK_COUNT_W = 4;
  localparam SEQ_W = 8;
  localparam [NUM_WACK*4-1:0] WACK_PORT = {4'd8, 4'd7, 4'd5, 4'd4, 4'd3};

  localparam [NUM_SRC*`SMN_UNIT_W-1:0] SRC_UNIT = {
    `SMN_UNIT_SCRUBBER,
    `SMN_UNIT_DMA,
    `SMN_UNIT_LAYERNORM,
    `SMN_UNIT_SOFTMAX,
    `SMN_UNIT_REQUANT,
    `SMN_UNIT_REQUANT,
    `SMN_UNIT_ARRAY,
    `SMN_UNIT_ARRAY
  };
  localparam [NUM_SRC*`SMN_CODE_W-1:0] SRC_CODE = {
    `SMN_EV_SCRUB_DOUBLE, {(NUM_SRC - 1) {`SMN_EV_ECC_DOUBLE}}
  };
  // slots each source can flag, and the source that reports the parameter
  // store alone
  localparam [NUM_SRC*4-1:0] SRC_SLOTS = {4'd1, 4'd4, 4'd8, 4'd4, 4'd8, 4'd4, 4'd8, 4'd4};
  localparam [NUM_SRC-1:0] SRC_PARAM = 8'b1000_0000;

  localparam [2:0] OP_IDLE = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_WRITE = 3'd2;
  localparam [2:0] OP_MERGE = 3'd3;
  localparam [2:0] OP_CHECK = 3'd4;
  localparam [2:0] OP_FIX = 3'd5;

  // port of each write acknowledgement, one for every write port
  function integer writer_port;
    input integer writer;
    begin
      writer_port = {28'd0, WACK_PORT[writer*4+:4]};
    end
  endfunction

  // a read-modify-write holds its bank until its write
  function op_locks;
    input [2:0] op;
    begin
      op_locks = (op == OP_MERGE) || (op == OP_FIX);
    end
  endfunction

  // normalized requests
  wire [         NUM_PORTS-1:0] port_valid;
  wire [         NUM_PORTS-1:0] port_write;
  wire [         NUM_PORTS-1:0] port_wide;
  wire [     NUM_PORTS*SAW-1:0] port_addr;
  // read ports carry no write data
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  NUM_PORTS*WIDE_W-1:0] port_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PORTS*WIDE_W/8-1:0] port_wstrb;
  wire [   NUM_PORTS*LANES-1:0] port_enable;

  assign port_valid = {
    erw_req_valid,
    dmaw_req_valid,
    dmar_req_valid,
    lnm_req_valid,
    smx_req_valid,
    rqw_req_valid,
    rqr_req_valid,
    tld_req_valid,
    str_req_valid
  };
  assign port_write = {1'b1, 1'b1, 1'b0, lnm_req_write, smx_req_write, 1'b1, 1'b0, 1'b0, 1'b0};
  assign port_wide = {1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, tld_req_wide, 1'b0};
  assign port_addr = {
    erw_req_addr,
    dmaw_req_addr,
    dmar_req_addr,
    lnm_req_addr,
    smx_req_addr,
    rqw_req_addr,
    rqr_req_addr,
    tld_req_addr,
    str_req_addr
  };
  assign port_enable = {{(NUM_PORTS - 2) * LANES{1'b1}}, tld_req_lanes, 4'b0000, str_req_lanes};
  assign port_wdata = {
    {WIDE_W{1'b0}},
    {`SMN_AXI_DW{1'b0}},
    dmaw_req_wdata,
    {WIDE_W{1'b0}},
    lnm_req_wdata,
    {`SMN_AXI_DW{1'b0}},
    smx_req_wdata,
    rqw_req_wdata,
    {3 * WIDE_W{1'b0}}
  };
  assign port_wstrb = {
    {(WIDE_W / 8 - 8) {1'b0}},
    8'hff,
    {`SMN_AXI_DW / 8{1'b0}},
    {`SMN_AXI_DW / 8{1'b1}},
    {WIDE_W / 8{1'b0}},
    lnm_req_wstrb,
    {`SMN_AXI_DW / 8{1'b0}},
    smx_req_wstrb,
    rqw_req_wstrb,
    {3 * WIDE_W / 8{1'b0}}
  };

  // sweep
  reg                   sweep_active_reg;
  reg [PARAM_ROW_W-1:0] sweep_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_active_reg <= 1'b1;
      sweep_row_reg    <= {PARAM_ROW_W{1'b0}};
    end else if (sweep_active_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (sweep_row_reg == SWEEP_LAST[PARAM_ROW_W-1:0]) begin
        sweep_active_reg <= 1'b0;
      end
    end
  end

  assign sweep_done = !sweep_active_reg;

  // request decode
  wire [      NUM_PORTS-1:0] port_param;
  wire [NUM_PORTS*BANKS-1:0] port_banks;
  wire [    NUM_PORTS*3-1:0] port_group;
  wire [   NUM_PORTS*11-1:0] port_row;
  wire [NUM_PORTS*LANES-1:0] port_lanes;
  wire [NUM_PORTS*LANES-1:0] port_partial;
  // the buffers keep only the fields that their port can vary
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    NUM_PORTS*3-1:0] port_lane;
  wire [      NUM_PORTS-1:0] port_carry;
  wire [    NUM_PORTS*8-1:0] port_slots;
  wire [   NUM_PORTS*11-1:0] port_next_row;
  wire [NUM_PORTS*LANES-1:0] port_merge;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar port;
  genvar lane;
  genvar group;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_decode
      // bits [2:0] of a request address are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SAW-1:0] addr;
      /* verilator lint_on UNUSEDSIGNAL */
      wire           param;
      wire [    7:0] slots;
      wire [    2:0] start;
      wire [   10:0] row;
      wire [    7:0] wraps;
      wire [    7:0] written;
      wire           carry;
      wire [    7:0] carried;

      // a write lane without strobes and a read lane not enabled are not
      // part of the request, so they are neither granted nor wrapped
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_written
        assign written[lane] = port_write[port] ? (|port_wstrb[port*WIDE_W/8+lane*8+:8]) :
            port_enable[port*LANES+lane];
        assign port_partial[port*LANES+lane] = slots[lane] && port_write[port] &&
            !(&port_wstrb[port*WIDE_W/8+lane*8+:8]);
      end

      assign addr = port_addr[port*SAW+:SAW];
      assign param = addr[`SMN_SPAD_PARAM_BIT];
      assign start = addr[`SMN_SPAD_LANE_MSB:`SMN_SPAD_LANE_LSB];
      assign row = param ? addr[`SMN_PARAM_WORD_MSB:3] : addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB];
      assign slots = ((param || WORD_PORTS[port]) ? 8'h01 : (port_wide[port] ? 8'hff : 8'h0f)) &
          written;
      assign wraps = ~(8'hff << start);

      // lanes wrapped past the last row of a group fall in row 0 of the next
      assign carry = !param && (addr[`SMN_SPAD_ROW_MSB:`SMN_SPAD_ROW_LSB] == LAST_ROW) &&
          (|(slots & ~(8'hff >> start)));

      assign port_param[port] = param;
      assign port_carry[port] = carry;
      assign carried = carry ? wraps : 8'h00;
      assign port_group[port*3+:3] = addr[`SMN_SPAD_GROUP_MSB:`SMN_SPAD_GROUP_LSB];
      assign port_lane[port*3+:3] = param ? 3'd0 : start;
      assign port_slots[port*8+:8] = slots;
      assign port_row[port*11+:11] = row;
      assign port_next_row[port*11+:11] = param ? row : carry ? 11'd0 : row + 11'd1;

      // lanes in bank order; lanes below the start lane fall in the next row
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [2:0] slot;
        wire       first;

        assign slot = param ? 3'd0 : lane[2:0] - start;
        assign first = !param || (lane == 0);

        assign port_lanes[port*LANES+lane] = first && slots[slot];
        assign port_merge[port*LANES+lane] = first && port_partial[port*LANES+slot];
      end

      // banks of the request, group by group
      for (group = 0; group < GROUPS; group = group + 1) begin : g_banks
        localparam [2:0] GROUP = group;

        wire home;
        wire next;

        assign home = !param && (port_group[port*3+:3] == GROUP);
        assign next = carry && (port_group[port*3+:3] + 3'd1 == GROUP);
        assign port_banks[port*BANKS+group*LANES+:LANES] = port_lanes[port*LANES+:LANES] &
            (({LANES{home}} & ~carried) | ({LANES{next}} & carried));
      end
    end
  endgenerate

  // request buffers
  localparam E_PARAM = 0;
  localparam E_ROW = 1;
  localparam E_BANKS = 12;
  localparam E_FIELDS = E_BANKS + BANKS;

  wire                           open_now;
  wire                           open_next;
  wire [          NUM_PORTS-1:0] port_ready;
  wire [          NUM_PORTS-1:0] head_valid;
  wire [          NUM_PORTS-1:0] head_param;
  wire [          NUM_PORTS-1:0] head_write;
  // the ports without a return path read no group, carry or slots, and
  // the read ports no data
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          NUM_PORTS-1:0] head_carry;
  wire [        NUM_PORTS*3-1:0] head_group;
  wire [        NUM_PORTS*8-1:0] head_slots;
  wire [   NUM_PORTS*WIDE_W-1:0] head_wdata;
  wire [ NUM_PORTS*WIDE_W/8-1:0] head_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        NUM_PORTS*3-1:0] head_start;
  wire [    NUM_PORTS*LANES-1:0] head_merge;
  wire [       NUM_PORTS*11-1:0] head_row;
  wire [       NUM_PORTS*11-1:0] head_next_row;
  wire [    NUM_PORTS*BANKS-1:0] head_banks;
  wire [        NUM_PORTS*2-1:0] buffer_count;
  wire [          NUM_PORTS-1:0] port_room;
  wire [          NUM_PORTS-1:0] port_hold;
  wire [          NUM_PORTS-1:0] port_grant;
  wire [          NUM_PORTS-1:0] param_grant;
  wire [NUM_SRC*EVQ_COUNT_W-1:0] evq_count;
  // the scrubber takes its room from the count itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SRC*EVQ_COUNT_W-1:0] evq_count_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        NUM_PORTS*3-1:0] port_inflight;
  wire [      (NUM_SRC-1)*3-1:0] port_inflight_next;
  wire [          NUM_PORTS-1:0] wack_room_next;

  assign open_now  = rst_n && !sweep_active_reg;
  assign open_next = !sweep_active_reg || (sweep_row_reg == SWEEP_LAST[PARAM_ROW_W-1:0]);

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_buffer
      // An entry holds only the fields that its port can vary, because
      // synthesis ties or merges the others and the entries have no reset.
      localparam MIXED = WRITE_PORTS[port] && READ_PORTS[port];
      localparam RETURNS = port < NUM_SRC - 1;
      localparam SLOTS = WIDE_PORTS[port] ? LANES : LANES / 2;
      localparam DATA_W = !WRITE_PORTS[port] || (port == P_ERW) ? 0 :
          WIDE_PORTS[port] ? WIDE_W : `SMN_AXI_DW;
      localparam STARTS = !WORD_PORTS[port] || RETURNS || (DATA_W != 0);
      localparam O_START = E_FIELDS;
      localparam O_WRITE = O_START + (STARTS ? 3 : 0);
      localparam O_CARRY = O_WRITE + (MIXED ? 1 : 0);
      localparam O_GROUP = O_CARRY + (RETURNS ? 1 : 0);
      localparam O_SLOTS = O_GROUP + (RETURNS ? 3 : 0);
      localparam O_MERGE = O_SLOTS + (SHAPED_PORTS[port] ? SLOTS : 0);
      localparam O_NEXT_ROW = O_MERGE + (MERGE_PORTS[port] ? LANES : 0);
      localparam CONTROL_W = O_NEXT_ROW + (WORD_PORTS[port] ? 0 : 11);
      localparam STRB_W = MERGE_PORTS[port] ? DATA_W / 8 : 0;
      localparam WIDTH = CONTROL_W + DATA_W + STRB_W;

      wire [WIDTH-1:0] push_entry;
      wire [WIDTH-1:0] entry;

      assign push_entry[E_PARAM] = port_param[port];
      assign push_entry[E_ROW+:11] = port_row[port*11+:11];
      assign push_entry[E_BANKS+:BANKS] = port_banks[port*BANKS+:BANKS];

      assign head_param[port] = entry[E_PARAM];
      assign head_row[port*11+:11] = entry[E_ROW+:11];
      assign head_banks[port*BANKS+:BANKS] = entry[E_BANKS+:BANKS];

      // a word request that neither returns nor carries data finds its
      // lane in its banks alone
      if (STARTS) begin : g_start
        assign push_entry[O_START+:3] = port_lane[port*3+:3];
        assign head_start[port*3+:3]  = entry[O_START+:3];
      end else begin : g_no_start
        assign head_start[port*3+:3] = 3'd0;
      end

      if (MIXED) begin : g_write
        assign push_entry[O_WRITE] = port_write[port];
        assign head_write[port] = entry[O_WRITE];
      end else begin : g_fixed_write
        assign head_write[port] = WRITE_PORTS[port];
      end

      if (RETURNS) begin : g_return
        assign push_entry[O_CARRY] = port_carry[port];
        assign push_entry[O_GROUP+:3] = port_group[port*3+:3];
        assign head_carry[port] = entry[O_CARRY];
        assign head_group[port*3+:3] = entry[O_GROUP+:3];
      end else begin : g_no_return
        assign head_carry[port] = 1'b0;
        assign head_group[port*3+:3] = 3'd0;
      end

      // a port without strobes or lane enables fills its slots from the start
      if (SHAPED_PORTS[port]) begin : g_slots
        assign push_entry[O_SLOTS+:SLOTS] = port_slots[port*8+:SLOTS];
        if (SLOTS < LANES) begin : g_narrow
          assign head_slots[port*8+:8] = {{(LANES - SLOTS) {1'b0}}, entry[O_SLOTS+:SLOTS]};
        end else begin : g_wide
          assign head_slots[port*8+:8] = entry[O_SLOTS+:SLOTS];
        end
      end else begin : g_fixed_slots
        assign head_slots[port*8+:8] = (head_param[port] || WORD_PORTS[port]) ? 8'h01 : 8'h0f;
      end

      if (MERGE_PORTS[port]) begin : g_merge
        assign push_entry[O_MERGE+:LANES] = port_merge[port*LANES+:LANES];
        assign head_merge[port*LANES+:LANES] = entry[O_MERGE+:LANES];
      end else begin : g_no_merge
        assign head_merge[port*LANES+:LANES] = {LANES{1'b0}};
      end

      // a word request never reaches past its start lane, so it has no next row
      if (WORD_PORTS[port]) begin : g_word
        assign head_next_row[port*11+:11] = head_row[port*11+:11];
      end else begin : g_next_row
        assign push_entry[O_NEXT_ROW+:11] = port_next_row[port*11+:11];
        assign head_next_row[port*11+:11] = entry[O_NEXT_ROW+:11];
      end

      // write data and strobes stay in request order until the grant
      if (DATA_W == 0) begin : g_control
        assign head_wdata[port*WIDE_W+:WIDE_W] = {WIDE_W{1'b0}};
      end else begin : g_data
        assign push_entry[CONTROL_W+:DATA_W] = port_wdata[port*WIDE_W+:DATA_W];
        if (DATA_W < WIDE_W) begin : g_narrow
          assign head_wdata[port*WIDE_W+:WIDE_W] = {
            {(WIDE_W - DATA_W) {1'b0}}, entry[CONTROL_W+:DATA_W]
          };
        end else begin : g_wide
          assign head_wdata[port*WIDE_W+:WIDE_W] = entry[CONTROL_W+:DATA_W];
        end
      end

      if (STRB_W == 0) begin : g_fixed_strobes
        assign head_wstrb[port*WIDE_W/8+:WIDE_W/8] = port_wstrb[port*WIDE_W/8+:WIDE_W/8];
      end else begin : g_strobes
        assign push_entry[CONTROL_W+DATA_W+:STRB_W] = port_wstrb[port*WIDE_W/8+:STRB_W];
        if (STRB_W < WIDE_W / 8) begin : g_narrow_strobes
          assign head_wstrb[port*WIDE_W/8+:WIDE_W/8] = {
            {(WIDE_W / 8 - STRB_W) {1'b0}}, entry[CONTROL_W+DATA_W+:STRB_W]
          };
        end else begin : g_wide_strobes
          assign head_wstrb[port*WIDE_W/8+:WIDE_W/8] = entry[CONTROL_W+DATA_W+:STRB_W];
        end
      end

      smn_spad_buffer #(
          .WIDTH(WIDTH)
      ) u_buffer (
          .clk       (clk),
          .rst_n     (rst_n),
          .open_next (open_next),
          .push_valid(port_valid[port]),
          .push_ready(port_ready[port]),
          .push_entry(push_entry),
          .pop       (port_grant[port]),
          .head_valid(head_valid[port]),
          .head_entry(entry),
          .count     (buffer_count[port*2+:2])
      );

      // A head is granted only with room in its event queue for the
      // events of every request of its port still in the bank pipeline and
      // of one more. The room is registered from the counts of the next
      // cycle, so the grant reads it from a register.
      if (port < NUM_SRC - 1) begin : g_credit
        smn_spad_room #(
            .DEPTH  (EVQ_DEPTH),
            .COUNT_W(EVQ_COUNT_W)
        ) u_room (
            .clk          (clk),
            .rst_n        (rst_n),
            .count_next   (evq_count_next[port*EVQ_COUNT_W+:EVQ_COUNT_W]),
            .inflight_next(port_inflight_next[port*3+:3]),
            .other_room   (wack_room_next[port]),
            .room         (port_room[port])
        );
      end else begin : g_no_credit
        reg room_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            room_reg <= 1'b1;
          end else begin
            room_reg <= wack_room_next[port];
          end
        end

        assign port_room[port] = room_reg;
      end
    end
  endgenerate

  assign str_req_ready  = port_ready[P_STR];
  assign tld_req_ready  = port_ready[P_TLD];
  assign rqr_req_ready  = port_ready[P_RQR];
  assign rqw_req_ready  = port_ready[P_RQW];
  assign smx_req_ready  = port_ready[P_SMX];
  assign lnm_req_ready  = port_ready[P_LNM];
  assign dmar_req_ready = port_ready[P_DMAR];
  assign dmaw_req_ready = port_ready[P_DMAW];
  assign erw_req_ready  = port_ready[P_ERW];

  // grants
  wire [      BANKS-1:0] bank_busy;
  wire                   param_busy;
  wire                   scrub_req;
  wire                   scrub_fix;
  wire [PARAM_ROW_W-1:0] scrub_row;
  wire                   scrub_grant;

  assign port_hold = head_valid & port_room & {NUM_PORTS{open_now}};

  smn_spad_grant #(
      .NUM_PORTS(NUM_PORTS),
      .GROUPS   (GROUPS),
      .LANES    (LANES)
  ) u_grant (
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

  // lane operations and rows of the heads, for the banks
  wire [         NUM_PORTS-1:0] bank_grant;
  wire [ NUM_PORTS*LANES*2-1:0] head_lane_op;
  wire [       NUM_PORTS*3-1:0] head_param_op;
  wire [NUM_PORTS*LANES*11-1:0] head_lane_row;

  assign bank_grant = port_grant & ~param_grant;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_head
      wire [7:0] wraps;

      assign wraps = ~(8'hff << head_start[port*3+:3]);

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign head_lane_row[(port*LANES+lane)*11+:11] = wraps[lane] ?
            head_next_row[port*11+:11] : head_row[port*11+:11];

        // a bank is granted only the lanes of the request, so its
        // operation needs no test of the lane
        assign head_lane_op[(port*LANES+lane)*2+:2] = !head_write[port] ? OP_READ[1:0] :
            head_merge[port*LANES+lane] ? OP_MERGE[1:0] : OP_WRITE[1:0];
      end

      assign head_param_op[port*3+:3] = !head_slots[port*8] ? OP_IDLE :
          !head_write[port] ? OP_READ : head_merge[port*LANES] ? OP_MERGE : OP_WRITE;
    end
  endgenerate

  // Write data is turned into lane order as its request is granted and
  // reaches the banks with them in the next cycle. Fixed strobes are not
  // kept.
  wire [NUM_PORTS*LANES*WORD_W-1:0] port_lane_wdata;
  wire [     NUM_PORTS*LANES*8-1:0] port_lane_wstrb;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_wdata
      if (port == P_ERW) begin : g_zero
        assign port_lane_wdata[port*LANES*WORD_W+:LANES*WORD_W] = {LANES * WORD_W{1'b0}};
        assign port_lane_wstrb[port*LANES*8+:LANES*8] = {LANES * 8{1'b1}};
      end else if (WRITE_PORTS[port]) begin : g_write
        wire [WIDE_W-1:0] wdata;
        wire [       2:0] start;

        assign wdata = head_wdata[port*WIDE_W+:WIDE_W];
        assign start = head_start[port*3+:3];

        // loaded in every cycle, so the grant does not drive the enables
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          wire [       2:0] slot;
          reg  [WORD_W-1:0] wdata1_reg;

          assign slot = lane[2:0] - start;

          always @(posedge clk) begin
            wdata1_reg <= wdata[slot*WORD_W+:WORD_W];
          end

          assign port_lane_wdata[(port*LANES+lane)*WORD_W+:WORD_W] = wdata1_reg;
        end

        if (MERGE_PORTS[port]) begin : g_strobes
          wire [WIDE_W/8-1:0] wstrb;

          assign wstrb = head_wstrb[port*WIDE_W/8+:WIDE_W/8];

          for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [2:0] slot;
            reg  [7:0] wstrb1_reg;

            assign slot = lane[2:0] - start;

            always @(posedge clk) begin
              wstrb1_reg <= wstrb[slot*8+:8];
            end

            assign port_lane_wstrb[(port*LANES+lane)*8+:8] = wstrb1_reg;
          end
        end else begin : g_fixed
          reg [2:0] start1_reg;

          always @(posedge clk) begin
            start1_reg <= start;
          end

          // fixed strobes are turned by the start lane of the bank stage
          for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [2:0] slot;

            assign slot = lane[2:0] - start1_reg;
            assign port_lane_wstrb[(port*LANES+lane)*8+:8] = port_wstrb[port*WIDE_W/8+slot*8+:8];
          end
        end
      end else begin : g_read
        assign port_lane_wdata[port*LANES*WORD_W+:LANES*WORD_W] = {LANES * WORD_W{1'b0}};
        assign port_lane_wstrb[port*LANES*8+:LANES*8] = {LANES * 8{1'b0}};
      end
    end
  endgenerate

  // banks
  wire [BANKS*WORD_W-1:0] bank_data;
  wire [       BANKS-1:0] bank_double;
  wire [       BANKS-1:0] bank_corr;
  wire [    BANKS*11-1:0] bank_row;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
        reg     [         1:0] op_next;
        reg     [        10:0] row_next;
        reg     [NUM_WACK-1:0] owner_next;
        reg     [         1:0] op1_reg;
        reg     [   ROW_W-1:0] row1_reg;
        reg     [NUM_WACK-1:0] owner1_reg;
        reg     [  WORD_W-1:0] wdata1;
        reg     [         7:0] wstrb1;
        wire    [   ROW_W-1:0] rd_row;
        // only the parameter store serves the scrubber
        /* verilator lint_off UNUSEDSIGNAL */
        wire    [         2:0] rd_op;
        wire                   rd_single;
        wire    [   ROW_W-1:0] late_row;
        /* verilator lint_on UNUSEDSIGNAL */
        wire                   locked;
        reg                    busy_reg;

        // The granted heads, one owner a bank. A bank has no check or fix,
        // so its operation keeps the two low bits, and only the write ports
        // are recorded as owners.
        integer                source;
        integer                writer;
        always @(*) begin
          op_next = OP_IDLE[1:0];
          row_next = 11'd0;
          owner_next = {NUM_WACK{1'b0}};
          if (sweep_active_reg) begin
            op_next = ({{(32 - PARAM_ROW_W) {1'b0}}, sweep_row_reg} < SPAD_DEPTH) ? OP_WRITE[1:0] :
                OP_IDLE[1:0];
            row_next = sweep_row_reg;
          end else begin
            for (source = 0; source < NUM_PORTS; source = source + 1) begin
              if (bank_grant[source] && head_banks[source*BANKS+group*LANES+lane]) begin
                op_next  = op_next | head_lane_op[(source*LANES+lane)*2+:2];
                row_next = row_next | head_lane_row[(source*LANES+lane)*11+:11];
              end
            end
            for (writer = 0; writer < NUM_WACK; writer = writer + 1) begin
              source = writer_port(writer);
              owner_next[writer] = bank_grant[source] && head_banks[source*BANKS+group*LANES+lane];
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            op1_reg <= OP_IDLE[1:0];
          end else begin
            op1_reg <= op_next;
          end
        end

        // A read-modify-write granted now holds the bank for the next three
        // cycles. The flag is registered from the grant and the first two
        // bank stages, so the grant reads it from a register.
        always @(posedge clk) begin
          if (!rst_n) begin
            busy_reg <= 1'b0;
          end else begin
            busy_reg <= op_locks({1'b0, op_next}) || locked;
          end
        end

        assign bank_busy[group*LANES+lane] = busy_reg;

        always @(posedge clk) begin
          row1_reg   <= row_next[ROW_W-1:0];
          owner1_reg <= owner_next;
        end

        always @(*) begin
          wdata1 = {WORD_W{1'b0}};
          wstrb1 = 8'd0;
          for (writer = 0; writer < NUM_WACK; writer = writer + 1) begin
            source = writer_port(writer);
            if (owner1_reg[writer]) begin
              wdata1 = wdata1 | port_lane_wdata[(source*LANES+lane)*WORD_W+:WORD_W];
              wstrb1 = wstrb1 | port_lane_wstrb[(source*LANES+lane)*8+:8];
            end
          end
        end

        smn_spad_bank #(
            .DEPTH (SPAD_DEPTH),
            .CHECKS(0)
        ) u_bank (
            .clk      (clk),
            .rst_n    (rst_n),
            .op1      ({1'b0, op1_reg}),
            .row1     (row1_reg),
            .wdata1   (wdata1),
            .wstrb1   (wstrb1),
            .busy_next(locked),
            .rd_op    (rd_op),
            .rd_row   (rd_row),
            .late_row (late_row),
            .rd_data  (bank_data[(group*LANES+lane)*WORD_W+:WORD_W]),
            .rd_single(rd_single),
            .rd_double(bank_double[group*LANES+lane]),
            .corr     (bank_corr[group*LANES+lane])
        );

        assign bank_row[(group*LANES+lane)*11+:11] = {{(11 - ROW_W) {1'b0}}, rd_row};
      end
    end
  endgenerate

  // parameter store
  reg     [            2:0] param_op_next;
  reg     [PARAM_ROW_W-1:0] param_row_next;
  reg     [   NUM_WACK-1:0] param_owner_next;
  reg     [            2:0] param_op1_reg;
  reg     [PARAM_ROW_W-1:0] param_row1_reg;
  reg     [   NUM_WACK-1:0] param_owner1_reg;
  reg     [     WORD_W-1:0] param_wdata1;
  reg     [            7:0] param_wstrb1;
  reg                       param_busy_reg;
  wire    [            2:0] param_rd_op;
  // the count of corrections reads the row one cycle later
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [PARAM_ROW_W-1:0] param_rd_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      param_locked;
  wire    [PARAM_ROW_W-1:0] param_late_row;
  wire    [     WORD_W-1:0] param_data;
  wire                      param_single;
  wire                      param_double;
  wire                      param_corr;

  integer                   param_source;
  integer                   param_writer;
  always @(*) begin
    param_op_next = OP_IDLE;
    param_row_next = {PARAM_ROW_W{1'b0}};
    param_owner_next = {NUM_WACK{1'b0}};
    if (sweep_active_reg) begin
      param_op_next  = OP_WRITE;
      param_row_next = sweep_row_reg;
    end else if (scrub_grant) begin
      param_op_next  = scrub_fix ? OP_FIX : OP_CHECK;
      param_row_next = scrub_row;
    end else begin
      for (param_source = 0; param_source < NUM_PORTS; param_source = param_source + 1) begin
        if (param_grant[param_source]) begin
          param_op_next  = param_op_next | head_param_op[param_source*3+:3];
          param_row_next = param_row_next | head_row[param_source*11+:PARAM_ROW_W];
        end
      end
      for (param_writer = 0; param_writer < NUM_WACK; param_writer = param_writer + 1) begin
        param_owner_next[param_writer] = param_grant[writer_port(param_writer)];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      param_op1_reg <= OP_IDLE;
    end else begin
      param_op1_reg <= param_op_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      param_busy_reg <= 1'b0;
    end else begin
      param_busy_reg <= op_locks(param_op_next) || param_locked;
    end
  end

  assign param_busy = param_busy_reg;

  always @(posedge clk) begin
    param_row1_reg   <= param_row_next;
    param_owner1_reg <= param_owner_next;
  end

  always @(*) begin
    param_wdata1 = {WORD_W{1'b0}};
    param_wstrb1 = 8'd0;
    for (param_writer = 0; param_writer < NUM_WACK; param_writer = param_writer + 1) begin
      param_source = writer_port(param_writer);
      if (param_owner1_reg[param_writer]) begin
        param_wdata1 = param_wdata1 | port_lane_wdata[(param_source*LANES)*WORD_W+:WORD_W];
        param_wstrb1 = param_wstrb1 | port_lane_wstrb[(param_source*LANES)*8+:8];
      end
    end
  end

  smn_spad_bank #(
      .DEPTH (`SMN_PARAM_DEPTH),
      .CHECKS(1)
  ) u_param_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .op1      (param_op1_reg),
      .row1     (param_row1_reg),
      .wdata1   (param_wdata1),
      .wstrb1   (param_wstrb1),
      .busy_next(param_locked),
      .rd_op    (param_rd_op),
      .rd_row   (param_rd_row),
      .late_row (param_late_row),
      .rd_data  (param_data),
      .rd_single(param_single),
      .rd_double(param_double),
      .corr     (param_corr)
  );
  // scrubber
  wire                     scrub_ev_push;
  wire [          SAW-1:0] scrub_ev_addr;
  wire [      NUM_SRC-1:0] ev_push;
  wire [  NUM_SRC*SAW-1:0] ev_push_addr;
  wire [NUM_SRC*LANES-1:0] ev_push_mask;
  wire [      NUM_SRC-1:0] ev_push_carry;

  smn_scrubber u_scrubber (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (!sweep_active_reg),
      .ev_room     (evq_count[SRC_SCRUB*EVQ_COUNT_W+:EVQ_COUNT_W] < EVQ_DEPTH),
      .req_valid   (scrub_req),
      .req_fix     (scrub_fix),
      .req_row     (scrub_row),
      .grant       (scrub_grant),
      .check_done  (param_rd_op == OP_CHECK),
      .check_single(param_single),
      .check_double(param_double),
      .fix_done    (param_rd_op == OP_FIX),
      .ev_push     (scrub_ev_push),
      .ev_addr     (scrub_ev_addr)
  );

  assign ev_push[SRC_SCRUB] = scrub_ev_push;
  assign ev_push_addr[SRC_SCRUB*SAW+:SAW] = scrub_ev_addr;
  assign ev_push_mask[SRC_SCRUB*LANES+:LANES] = {{(LANES - 1) {1'b0}}, 1'b1};
  assign ev_push_carry[SRC_SCRUB] = 1'b0;

  // return paths; the requantizer write port has no response
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_SRC-2:0] port_rsp_valid;
  wire [(NUM_SRC-1)*WIDE_W-1:0] port_rsp_data;
  wire [           NUM_SRC-2:0] port_rsp_poison;
  /* verilator lint_on UNUSEDSIGNAL */
  // only a port that only writes lends its stages to its acknowledgements
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     (NUM_SRC-1)*4-1:0] port_stages;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (port = 0; port < NUM_SRC - 1; port = port + 1) begin : g_port
      localparam DATA_W = ((port == P_TLD) || (port == P_RQW) || (port == P_LNM)) ? WIDE_W :
          `SMN_AXI_DW;

      localparam SLOTS = DATA_W / WORD_W;

      wire [DATA_W-1:0] rsp_data;
      wire [ SLOTS-1:0] request_slots;

      // only the ports with strobes or lane enables read their slots
      if (SHAPED_PORTS[port]) begin : g_slots
        assign request_slots = head_slots[port*8+:SLOTS];
      end else begin : g_fixed_slots
        assign request_slots = {SLOTS{1'b0}};
      end

      smn_spad_port #(
          .DATA_W(DATA_W),
          .READS (READ_PORTS[port]),
          .WRITES(WRITE_PORTS[port]),
          .SHAPED(SHAPED_PORTS[port])
      ) u_port (
          .clk          (clk),
          .rst_n        (rst_n),
          .accept       (port_grant[port]),
          .request_read (!head_write[port]),
          .request_slots(request_slots),
          .request_param(head_param[port]),
          .request_group(head_group[port*3+:3]),
          .request_carry(head_carry[port]),
          .request_lane (head_start[port*3+:3]),
          .request_row  (head_row[port*11+:11]),
          .bank_data    (bank_data),
          .bank_double  (bank_double),
          .param_data   (param_data),
          .param_double (param_double),
          .rsp_valid    (port_rsp_valid[port]),
          .rsp_data     (rsp_data),
          .rsp_poison   (port_rsp_poison[port]),
          .stages       (port_stages[port*4+:4]),
          .inflight     (port_inflight[port*3+:3]),
          .inflight_next(port_inflight_next[port*3+:3]),
          .ev_push      (ev_push[port]),
          .ev_addr      (ev_push_addr[port*SAW+:SAW]),
          .ev_mask      (ev_push_mask[port*LANES+:LANES]),
          .ev_carry     (ev_push_carry[port])
      );

      if (DATA_W < WIDE_W) begin : g_narrow
        assign port_rsp_data[port*WIDE_W+:WIDE_W] = {{(WIDE_W - DATA_W) {1'b0}}, rsp_data};
      end else begin : g_wide
        assign port_rsp_data[port*WIDE_W+:WIDE_W] = rsp_data;
      end
    end
  endgenerate

  assign port_inflight[P_DMAW*3+:3] = 3'd0;
  assign port_inflight[P_ERW*3+:3] = 3'd0;

  assign str_rsp_valid = port_rsp_valid[P_STR];
  assign str_rsp_data = port_rsp_data[P_STR*WIDE_W+:`SMN_AXI_DW];
  assign str_rsp_poison = port_rsp_poison[P_STR];
  assign tld_rsp_valid = port_rsp_valid[P_TLD];
  assign tld_rsp_data = port_rsp_data[P_TLD*WIDE_W+:WIDE_W];
  assign tld_rsp_poison = port_rsp_poison[P_TLD];
  assign rqr_rsp_valid = port_rsp_valid[P_RQR];
  assign rqr_rsp_data = port_rsp_data[P_RQR*WIDE_W+:`SMN_AXI_DW];
  assign rqr_rsp_poison = port_rsp_poison[P_RQR];
  assign smx_rsp_valid = port_rsp_valid[P_SMX];
  assign smx_rsp_data = port_rsp_data[P_SMX*WIDE_W+:`SMN_AXI_DW];
  assign smx_rsp_poison = port_rsp_poison[P_SMX];
  assign lnm_rsp_valid = port_rsp_valid[P_LNM];
  assign lnm_rsp_data = port_rsp_data[P_LNM*WIDE_W+:WIDE_W];
  assign lnm_rsp_poison = port_rsp_poison[P_LNM];
  assign dmar_rsp_valid = port_rsp_valid[P_DMAR];
  assign dmar_rsp_data = port_rsp_data[P_DMAR*WIDE_W+:`SMN_AXI_DW];
  assign dmar_rsp_poison = port_rsp_poison[P_DMAR];

  // events posted to the queues and taken from the output
  wire    [SEQ_W-1:0] ev_posted;
  wire    [SEQ_W-1:0] ev_taken;

  // A write waits for the events pushed in its own cycle as well, because
  // the ports post the events of their check stage one cycle late.
  reg     [SEQ_W-1:0] ev_posted_next;
  integer             pusher;
  always @(*) begin
    ev_posted_next = ev_posted;
    for (pusher = 0; pusher < NUM_SRC; pusher = pusher + 1) begin
      ev_posted_next = ev_posted_next + {{(SEQ_W - 1) {1'b0}}, ev_push[pusher]};
    end
  end

  // write acknowledgements; the rewrite port has no output for its own
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             NUM_WACK-1:0] wack;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_WACK*WACK_COUNT_W-1:0] wack_outstanding;
  wire [NUM_WACK*WACK_COUNT_W-1:0] wack_outstanding_next;

  genvar writer;
  generate
    for (writer = 0; writer < NUM_WACK; writer = writer + 1) begin : g_wack
      localparam WPORT = WACK_PORT[writer*4+:4];

      wire       accept;
      wire [3:0] stages;

      assign accept = port_grant[WPORT] && head_write[WPORT];

      // the pipeline of a port that only writes holds exactly these stages
      if ((WPORT < NUM_SRC - 1) && !READ_PORTS[WPORT]) begin : g_port_stages
        assign stages = port_stages[WPORT*4+:4];
      end else begin : g_stages
        reg [3:0] stage_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            stage_reg <= 4'd0;
          end else begin
            stage_reg <= {stage_reg[2:0], accept};
          end
        end

        assign stages = stage_reg;
      end

      smn_spad_wack #(
          .DEPTH(WACK_DEPTH),
          .SEQ_W(SEQ_W)
      ) u_wack (
          .clk             (clk),
          .rst_n           (rst_n),
          .accept          (accept),
          .stages          (stages),
          .posted          (ev_posted_next),
          .taken           (ev_taken),
          .wack            (wack[writer]),
          .outstanding     (wack_outstanding[writer*WACK_COUNT_W+:WACK_COUNT_W]),
          .outstanding_next(wack_outstanding_next[writer*WACK_COUNT_W+:WACK_COUNT_W])
      );

      assign wack_room_next[WPORT] =
          wack_outstanding_next[writer*WACK_COUNT_W+:WACK_COUNT_W] < WACK_DEPTH;
    end

    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_no_wack
      if (!WRITE_PORTS[port]) begin : g_read
        assign wack_room_next[port] = 1'b1;
      end
    end
  endgenerate

  assign rqw_wack  = wack[0];
  assign smx_wack  = wack[1];
  assign lnm_wack  = wack[2];
  assign dmaw_wack = wack[3];

  // events
  smn_spad_events #(
      .NUM_SRC  (NUM_SRC),
      .DEPTH    (EVQ_DEPTH),
      .SEQ_W    (SEQ_W),
      .SRC_UNIT (SRC_UNIT),
      .SRC_CODE (SRC_CODE),
      .SRC_SLOTS(SRC_SLOTS),
      .SRC_PARAM(SRC_PARAM)
  ) u_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ev_push),
      .push_addr (ev_push_addr),
      .push_mask (ev_push_mask),
      .push_carry(ev_push_carry),
      .count     (evq_count),
      .count_next(evq_count_next),
      .posted    (ev_posted),
      .taken     (ev_taken),
      .ev_valid  (ev_valid),
      .ev_ready  (ev_ready),
      .ev_code   (ev_code),
      .ev_unit   (ev_unit),
      .ev_addr   (ev_addr)
  );

  // corrected-error count
  smn_spad_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_corr     (bank_corr),
      .bank_row      (bank_row),
      .param_corr    (param_corr),
      .param_late_row(param_late_row),
      .ecc_corr_inc  (ecc_corr_inc),
      .ecc_corr_addr (ecc_corr_addr)
  );

  // nothing buffered, queued, checked or waiting for its acknowledgement
  assign idle = !ev_valid && (evq_count == {NUM_SRC * EVQ_COUNT_W{1'b0}}) &&
      (buffer_count == {NUM_PORTS * 2{1'b0}}) && (port_inflight == {NUM_PORTS * 3{1'b0}}) &&
      (wack_outstanding == {NUM_WACK * WACK_COUNT_W{1'b0}});

endmodule
