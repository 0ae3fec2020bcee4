`include "smn_defs.vh"

module smn_grant_trace (
    input wire clk,
    input wire rst_n,
    input wire engine_rst_n,
    input wire engine_resetting,
    input wire engine_abort,
    input wire sw_engine_reset,
    input wire sweep_done,

    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire m_axi_bvalid,
    input wire m_axi_bready,
    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire s_axil_wvalid,
    input wire s_axil_wready,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire s_axil_bvalid,
    input wire s_axil_bready,

    input wire                    str_req_valid,
    input wire                    str_req_ready,
    input wire [`SMN_SPAD_AW-1:0] str_req_addr,
    input wire [             3:0] str_req_lanes,
    input wire                    str_rsp_valid,
    input wire                    str_rsp_poison,

    input wire                    tld_req_valid,
    input wire                    tld_req_ready,
    input wire [`SMN_SPAD_AW-1:0] tld_req_addr,
    input wire [             7:0] tld_req_lanes,
    input wire                    tld_req_wide,
    input wire                    tld_rsp_valid,
    input wire                    tld_rsp_poison,

    input wire                    rqr_req_valid,
    input wire                    rqr_req_ready,
    input wire [`SMN_SPAD_AW-1:0] rqr_req_addr,
    input wire                    rqr_rsp_valid,
    input wire                    rqr_rsp_poison,

    input wire                    rqw_req_valid,
    input wire                    rqw_req_ready,
    input wire [`SMN_SPAD_AW-1:0] rqw_req_addr,
    input wire                    rqw_wack,

    input wire                    smx_req_valid,
    input wire                    smx_req_ready,
    input wire                    smx_req_write,
    input wire [`SMN_SPAD_AW-1:0] smx_req_addr,
    input wire                    smx_rsp_valid,
    input wire                    smx_rsp_poison,
    input wire                    smx_wack,

    input wire                    lnm_req_valid,
    input wire                    lnm_req_ready,
    input wire                    lnm_req_write,
    input wire [`SMN_SPAD_AW-1:0] lnm_req_addr,
    input wire                    lnm_rsp_valid,
    input wire                    lnm_rsp_poison,
    input wire                    lnm_wack,

    input wire                    dmaw_req_valid,
    input wire                    dmaw_req_ready,
    input wire [`SMN_SPAD_AW-1:0] dmaw_req_addr,
    input wire                    dmaw_wack,

    input wire                    dmar_req_valid,
    input wire                    dmar_req_ready,
    input wire [`SMN_SPAD_AW-1:0] dmar_req_addr,
    input wire                    dmar_rsp_valid,
    input wire                    dmar_rsp_poison,

    input wire                    erw_req_valid,
    input wire                    erw_req_ready,
    input wire [`SMN_SPAD_AW-1:0] erw_req_addr
);

  // record kinds and port numbers, as in the harness
  localparam KIND_REQUEST = 0;
  localparam KIND_RESPONSE = 1;
  localparam KIND_WACK = 2;
  localparam KIND_STATE = 3;
  localparam KIND_AXI = 4;
  localparam PORT_STR = 0;
  localparam PORT_TLD = 1;
  localparam PORT_RQR = 2;
  localparam PORT_RQW = 3;
  localparam PORT_SMX = 4;
  localparam PORT_LNM = 5;
  localparam PORT_DMAW = 6;
  localparam PORT_DMAR = 7;
  localparam PORT_ERW = 8;
  localparam NUM_PORTS = 9;
  localparam COUNT_W = 8;
  localparam RECENT = 16;

  import "DPI-C" function void smn_grant_trace(
    input int kind,
    input int port,
    input int address,
    input int detail
  );
  import "DPI-C" function void smn_grant_state(input int state);

  // records go out only with +grant_trace, so other runs pay for none
  bit enabled;
  initial enabled = $test$plusargs("grant_trace");

  wire [NUM_PORTS-1:0] request;
  wire [NUM_PORTS-1:0] read_request;
  wire [NUM_PORTS-1:0] response;
  wire [4:0] state;
  wire [8:0] full_state;
  wire [12:0] axi;
  reg ar_taken_reg;
  reg aw_taken_reg;
  reg arvalid_reg;
  reg awvalid_reg;

  assign request = {
    erw_req_valid && erw_req_ready,
    dmar_req_valid && dmar_req_ready,
    dmaw_req_valid && dmaw_req_ready,
    lnm_req_valid && lnm_req_ready,
    smx_req_valid && smx_req_ready,
    rqw_req_valid && rqw_req_ready,
    rqr_req_valid && rqr_req_ready,
    tld_req_valid && tld_req_ready,
    str_req_valid && str_req_ready
  };
  assign read_request = {
    1'b0,
    request[PORT_DMAR],
    1'b0,
    request[PORT_LNM] && !lnm_req_write,
    request[PORT_SMX] && !smx_req_write,
    1'b0,
    request[PORT_RQR],
    request[PORT_TLD],
    request[PORT_STR]
  };
  assign response = {
    1'b0,
    dmar_rsp_valid,
    1'b0,
    lnm_rsp_valid,
    smx_rsp_valid,
    1'b0,
    rqr_rsp_valid,
    tld_rsp_valid,
    str_rsp_valid
  };
  assign state = {sw_engine_reset, sweep_done, engine_abort, engine_resetting, engine_rst_n};
  assign full_state = {rst_n, 3'b000, state};

  // Transfers of both ports, and a read or write address presented anew:
  // valid rising, or valid held after a handshake.
  assign axi = {
    s_axil_bvalid && s_axil_bready,
    s_axil_rvalid && s_axil_rready,
    s_axil_arvalid && s_axil_arready,
    s_axil_wvalid && s_axil_wready,
    s_axil_awvalid && s_axil_awready,
    1'b0,
    m_axi_awvalid && (!awvalid_reg || aw_taken_reg),
    m_axi_arvalid && (!arvalid_reg || ar_taken_reg),
    m_axi_bvalid && m_axi_bready,
    m_axi_rvalid && m_axi_rready,
    m_axi_wvalid && m_axi_wready,
    m_axi_awvalid && m_axi_awready,
    m_axi_arvalid && m_axi_arready
  };

  // the state as it changes, so the harness sees it before the next edge
  always @(full_state) begin
    if (enabled) smn_grant_state(int'(full_state));
  end

  // reads accepted and not yet returned, and ports with a handshake of late
  reg [COUNT_W-1:0] pending_reg[NUM_PORTS];
  reg [ RECENT-1:0] recent_reg [NUM_PORTS];
  reg [        8:0] state_reg;
  reg               state_known_reg;

  integer busy_ports;
  integer reads_pending;
  always @(*) begin
    busy_ports = 0;
    reads_pending = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      busy_ports = busy_ports + ((recent_reg[port] != '0) ? 1 : 0);
      reads_pending = reads_pending + ((pending_reg[port] != '0) ? 1 : 0);
    end
  end

  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || !engine_rst_n) begin
        pending_reg[port] <= '0;
        recent_reg[port]  <= '0;
      end else begin
        pending_reg[port] <= pending_reg[port] + COUNT_W'(read_request[port]) - COUNT_W'(response[port]);
        recent_reg[port]  <= {recent_reg[port][RECENT-2:0], request[port]};
      end
    end
  end

  function automatic int port_address(input integer index);
    case (index)
      PORT_STR: port_address = int'(str_req_addr);
      PORT_TLD: port_address = int'(tld_req_addr);
      PORT_RQR: port_address = int'(rqr_req_addr);
      PORT_RQW: port_address = int'(rqw_req_addr);
      PORT_SMX: port_address = int'(smx_req_addr);
      PORT_LNM: port_address = int'(lnm_req_addr);
      PORT_DMAW: port_address = int'(dmaw_req_addr);
      PORT_DMAR: port_address = int'(dmar_req_addr);
      PORT_ERW: port_address = int'(erw_req_addr);
      default: port_address = 0;
    endcase
  endfunction

  // lanes in bits [7:0], a write in bit 8, 64 bytes in bit 9
  function automatic int port_detail(input integer index);
    case (index)
      PORT_STR: port_detail = int'(str_req_lanes);
      PORT_TLD: port_detail = tld_req_wide ? (int'(tld_req_lanes) | 'h200) : (int'(tld_req_lanes) & 'h0f);
      PORT_RQR: port_detail = 'h0f;
      PORT_RQW: port_detail = 'h3ff;
      PORT_SMX: port_detail = smx_req_write ? 'h10f : 'h0f;
      PORT_LNM: port_detail = lnm_req_write ? 'h3ff : 'h2ff;
      PORT_DMAW: port_detail = 'h10f;
      PORT_DMAR: port_detail = 'h0f;
      default: port_detail = 'h101;
    endcase
  endfunction

  function automatic int port_poison(input integer index);
    case (index)
      PORT_STR: port_poison = int'(str_rsp_poison);
      PORT_TLD: port_poison = int'(tld_rsp_poison);
      PORT_RQR: port_poison = int'(rqr_rsp_poison);
      PORT_SMX: port_poison = int'(smx_rsp_poison);
      PORT_LNM: port_poison = int'(lnm_rsp_poison);
      default: port_poison = int'(dmar_rsp_poison);
    endcase
  endfunction

  wire [NUM_PORTS-1:0] wack = {2'b00, dmaw_wack, lnm_wack, smx_wack, rqw_wack, 3'b000};

  always @(posedge clk) begin
    state_reg <= full_state;
    state_known_reg <= 1'b1;
    ar_taken_reg <= m_axi_arvalid && m_axi_arready;
    aw_taken_reg <= m_axi_awvalid && m_axi_awready;
    arvalid_reg <= m_axi_arvalid;
    awvalid_reg <= m_axi_awvalid;
    if (enabled) begin
      if (!state_known_reg || full_state != state_reg) smn_grant_trace(KIND_STATE, 0, 0, int'(full_state));
      if (axi != '0) smn_grant_trace(KIND_AXI, 0, 0, int'(axi));
      if (rst_n) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (request[port]) smn_grant_trace(KIND_REQUEST, port, port_address(port), port_detail(port));
          if (response[port]) smn_grant_trace(KIND_RESPONSE, port, 0, port_poison(port));
          if (wack[port]) smn_grant_trace(KIND_WACK, port, 0, 0);
        end
      end
    end
  end

  // a weight half read by the tile loader and written by the DMA in one
  // cycle, or within four cycles, since a 64-byte tile read takes every
  // bank of its group row
  wire tld_half = tld_req_addr[`SMN_SPAD_AW-1:18] == '0;
  wire dmaw_half = dmaw_req_addr[`SMN_SPAD_AW-1:18] == '0;
  reg [2:0] fill_recent_reg[2];
  always @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      if (!rst_n || !engine_rst_n) begin
        fill_recent_reg[half] <= 3'd0;
      end else if (request[PORT_DMAW] && dmaw_half && dmaw_req_addr[17] == half[0]) begin
        fill_recent_reg[half] <= 3'd4;
      end else if (fill_recent_reg[half] != 3'd0) begin
        fill_recent_reg[half] <= fill_recent_reg[half] - 3'd1;
      end
    end
  end
  c_tile_near_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      request[PORT_TLD] && tld_half && fill_recent_reg[tld_req_addr[17]] != 3'd0);
  c_tile_beside_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      request[PORT_TLD] && request[PORT_DMAW] && tld_half && dmaw_half &&
      tld_req_addr[17] == dmaw_req_addr[17]);
  c_reset_read_pending :
  cover property (@(posedge clk) disable iff (!rst_n) sw_engine_reset && reads_pending != 0);
  c_reset_poison_return :
  cover property (@(posedge clk) disable iff (!rst_n)
      engine_resetting && engine_rst_n && (response & {
    3'b000,
    lnm_rsp_poison,
    smx_rsp_poison,
    1'b0,
    rqr_rsp_poison,
    tld_rsp_poison,
    str_rsp_poison
  }) != '0);
  c_abort_read_returns :
  cover property (@(posedge clk) disable iff (!rst_n) engine_abort && response != '0);
  // the counts hold their random start until the first reset, so a fall of rst_n counts only after it
  bit running;
  initial running = 1'b0;
  always @(posedge clk) begin
    if (rst_n) running <= 1'b1;
  end
  c_rst_n_spad_busy :
  cover property (@(posedge clk) $fell(rst_n) && running && busy_ports >= 4);
  c_engine_reset_busy :
  cover property (@(posedge clk) disable iff (!rst_n) sw_engine_reset && busy_ports >= 4);

endmodule

bind smn_npu_top smn_grant_trace u_grant_trace (
    .clk             (clk),
    .rst_n           (rst_n),
    .engine_rst_n    (engine_rst_n),
    .engine_resetting(engine_resetting),
    .engine_abort    (engine_abort),
    .sw_engine_reset (sw_engine_reset),
    .sweep_done      (u_spad.sweep_done),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .str_req_valid   (u_spad.str_req_valid),
    .str_req_ready   (u_spad.str_req_ready),
    .str_req_addr    (u_spad.str_req_addr),
    .str_req_lanes   (u_spad.str_req_lanes),
    .str_rsp_valid   (u_spad.str_rsp_valid),
    .str_rsp_poison  (u_spad.str_rsp_poison),
    .tld_req_valid   (u_spad.tld_req_valid),
    .tld_req_ready   (u_spad.tld_req_ready),
    .tld_req_addr    (u_spad.tld_req_addr),
    .tld_req_lanes   (u_spad.tld_req_lanes),
    .tld_req_wide    (u_spad.tld_req_wide),
    .tld_rsp_valid   (u_spad.tld_rsp_valid),
    .tld_rsp_poison  (u_spad.tld_rsp_poison),
    .rqr_req_valid   (u_spad.rqr_req_valid),
    .rqr_req_ready   (u_spad.rqr_req_ready),
    .rqr_req_addr    (u_spad.rqr_req_addr),
    .rqr_rsp_valid   (u_spad.rqr_rsp_valid),
    .rqr_rsp_poison  (u_spad.rqr_rsp_poison),
    .rqw_req_valid   (u_spad.rqw_req_valid),
    .rqw_req_ready   (u_spad.rqw_req_ready),
    .rqw_req_addr    (u_spad.rqw_req_addr),
    .rqw_wack        (u_spad.rqw_wack),
    .smx_req_valid   (u_spad.smx_req_valid),
    .smx_req_ready   (u_spad.smx_req_ready),
    .smx_req_write   (u_spad.smx_req_write),
    .smx_req_addr    (u_spad.smx_req_addr),
    .smx_rsp_valid   (u_spad.smx_rsp_valid),
    .smx_rsp_poison  (u_spad.smx_rsp_poison),
    .smx_wack        (u_spad.smx_wack),
    .lnm_req_valid   (u_spad.lnm_req_valid),
    .lnm_req_ready   (u_spad.lnm_req_ready),
    .lnm_req_write   (u_spad.lnm_req_write),
    .lnm_req_addr    (u_spad.lnm_req_addr),
    .lnm_rsp_valid   (u_spad.lnm_rsp_valid),
    .lnm_rsp_poison  (u_spad.lnm_rsp_poison),
    .lnm_wack        (u_spad.lnm_wack),
    .dmaw_req_valid  (u_spad.dmaw_req_valid),
    .dmaw_req_ready  (u_spad.dmaw_req_ready),
    .dmaw_req_addr   (u_spad.dmaw_req_addr),
    .dmaw_wack       (u_spad.dmaw_wack),
    .dmar_req_valid  (u_spad.dmar_req_valid),
    .dmar_req_ready  (u_spad.dmar_req_ready),
    .dmar_req_addr   (u_spad.dmar_req_addr),
    .dmar_rsp_valid  (u_spad.dmar_rsp_valid),
    .dmar_rsp_poison (u_spad.dmar_rsp_poison),
    .erw_req_valid   (u_spad.erw_req_valid),
    .erw_req_ready   (u_spad.erw_req_ready),
    .erw_req_addr    (u_spad.erw_req_addr)
);
