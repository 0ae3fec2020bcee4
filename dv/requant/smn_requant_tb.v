`include "smn_defs.vh"

module smn_requant_tb #(
    parameter NUM_PE = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         engine_abort,
    output wire                         accum_idle,
    output wire                         requant_idle,
    input  wire                         ac_valid,
    input  wire                         ac_bank,
    input  wire [  `SMN_PSUM_ROW_W-1:0] ac_row,
    input  wire                         ac_first,
    input  wire                         ac_end,
    input  wire [NUM_PE*`SMN_ACC_W-1:0] ac_data,
    input  wire                         ac_bias_valid,
    input  wire                         ac_bias_bank,
    input  wire [NUM_PE*`SMN_ACC_W-1:0] ac_bias_data,
    output wire [                  1:0] bank_free,
    output wire [                  1:0] bank_full,
    output wire                         ps_rd_valid,
    output wire                         ps_release,
    output wire                         ps_release_bank,
    input  wire                         rc_valid,
    output wire                         rc_ready,
    input  wire                         rc_bank,
    input  wire [      `SMN_MODE_W-1:0] rc_mode,
    input  wire [     `SMN_SPAD_AW-1:0] rc_dst_addr,
    input  wire [                 15:0] rc_dst_pitch,
    input  wire [    `SMN_PSUM_ROW_W:0] rc_rows_valid,
    input  wire [                  5:0] rc_cols_valid,
    input  wire [                 31:0] rc_factor,
    input  wire [                  5:0] rc_shift,
    input  wire                         rc_gelu,
    input  wire                         rc_gelu_load,
    input  wire                         rc_residual,
    input  wire [     `SMN_SPAD_AW-1:0] rc_res_addr,
    input  wire [                  7:0] rc_res_scale,
    input  wire [                  5:0] rc_res_shift,
    output wire                         pass_done,
    output wire                         rqr_req_valid,
    input  wire                         rqr_req_ready,
    output wire [     `SMN_SPAD_AW-1:0] rqr_req_addr,
    input  wire                         rqr_rsp_valid,
    input  wire [      `SMN_AXI_DW-1:0] rqr_rsp_data,
    output wire                         rqw_req_valid,
    input  wire                         rqw_req_ready,
    output wire [     `SMN_SPAD_AW-1:0] rqw_req_addr,
    output wire [    2*`SMN_AXI_DW-1:0] rqw_req_wdata,
    output wire [  2*`SMN_AXI_DW/8-1:0] rqw_req_wstrb,
    output wire [                  7:0] sat_inc,
    output wire                         ev_valid,
    output wire [      `SMN_CODE_W-1:0] ev_code,
    output wire [      `SMN_UNIT_W-1:0] ev_unit,
    output wire [      `SMN_AXI_AW-1:0] ev_addr
);

  localparam PSUM_W = NUM_PE * `SMN_ACC_W;

  wire                       ps_rd_bank;
  wire [`SMN_PSUM_ROW_W-1:0] ps_rd_row;
  wire [         PSUM_W-1:0] ps_rd_data;
  wire [         PSUM_W-1:0] ps_rd_bias;

  smn_accum #(
      .NUM_PE(NUM_PE)
  ) u_accum (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (engine_abort),
      .idle         (accum_idle),
      .ac_valid     (ac_valid),
      .ac_bank      (ac_bank),
      .ac_row       (ac_row),
      .ac_first     (ac_first),
      .ac_end       (ac_end),
      .ac_data      (ac_data),
      .ac_bias_valid(ac_bias_valid),
      .ac_bias_bank (ac_bias_bank),
      .ac_bias_data (ac_bias_data),
      .bank_free    (bank_free),
      .bank_full    (bank_full),
      .rd_valid     (ps_rd_valid),
      .rd_bank      (ps_rd_bank),
      .rd_row       (ps_rd_row),
      .rd_data      (ps_rd_data),
      .rd_bias      (ps_rd_bias),
      .release_valid(ps_release),
      .release_bank (ps_release_bank),
      .ev_valid     (ev_valid),
      .ev_code      (ev_code),
      .ev_unit      (ev_unit),
      .ev_addr      (ev_addr)
  );

  smn_requant #(
      .NUM_PE   (NUM_PE),
      .SAT_INC_W(8)
  ) u_requant (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (engine_abort),
      .idle           (requant_idle),
      .rc_valid       (rc_valid),
      .rc_ready       (rc_ready),
      .rc_bank        (rc_bank),
      .rc_mode        (rc_mode),
      .rc_dst_addr    (rc_dst_addr),
      .rc_dst_pitch   (rc_dst_pitch),
      .rc_rows_valid  (rc_rows_valid),
      .rc_cols_valid  (rc_cols_valid),
      .rc_factor      (rc_factor),
      .rc_shift       (rc_shift),
      .rc_gelu        (rc_gelu),
      .rc_gelu_load   (rc_gelu_load),
      .rc_residual    (rc_residual),
      .rc_res_addr    (rc_res_addr),
      .rc_res_scale   (rc_res_scale),
      .rc_res_shift   (rc_res_shift),
      .pass_done      (pass_done),
      .bank_full      (bank_full),
      .ps_rd_valid    (ps_rd_valid),
      .ps_rd_bank     (ps_rd_bank),
      .ps_rd_row      (ps_rd_row),
      .ps_rd_data     (ps_rd_data),
      .ps_rd_bias     (ps_rd_bias),
      .ps_release     (ps_release),
      .ps_release_bank(ps_release_bank),
      .rqr_req_valid  (rqr_req_valid),
      .rqr_req_ready  (rqr_req_ready),
      .rqr_req_addr   (rqr_req_addr),
      .rqr_rsp_valid  (rqr_rsp_valid),
      .rqr_rsp_data   (rqr_rsp_data),
      .rqw_req_valid  (rqw_req_valid),
      .rqw_req_ready  (rqw_req_ready),
      .rqw_req_addr   (rqw_req_addr),
      .rqw_req_wdata  (rqw_req_wdata),
      .rqw_req_wstrb  (rqw_req_wstrb),
      .sat_inc        (sat_inc)
  );

endmodule
