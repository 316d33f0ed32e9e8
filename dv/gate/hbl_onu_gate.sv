// Takes the place of hbl_onu in its harness, with the netlist of the build
// wrapper driving every port. The netlist is flat, so the link between the
// PHY and the framing sublayer that the harness monitors is taken from an
// RTL copy of hbl_onu on the same inputs, whose outputs are left open. Cfg
// must be the configuration that the netlist was built for.
module hbl_onu_gate #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned US_LANES = US_W / 32
) (
    input  logic                                       clk_line,
    input  logic                                       rst_line_n,
    output logic                                       line_active,
    input  logic                          [     W-1:0] rx_data,
    input  logic                                       rx_sd,
    output logic                                       rx_slip,
    output logic                          [     W-1:0] tx_data,
    output logic                          [     W-1:0] tx_en,
    input  logic                                       tx_strobe,
    output logic                                       pps,
    output logic                          [      47:0] tod_sec,
    output logic                          [      29:0] tod_ns,
    output logic                                       m_xgem_tvalid,
    output logic                          [     W-1:0] m_xgem_tdata,
    output logic                          [   W/8-1:0] m_xgem_tkeep,
    output logic                                       m_xgem_tlast,
    output hbl_xgtc_pkg::hbl_xgem_tuser_t              m_xgem_tuser,
    output logic                                       sdu_req_valid,
    input  logic                                       sdu_req_ready,
    output hbl_xgtc_pkg::hbl_sdu_req_t                 sdu_req,
    input  logic                                       s_sdu_tvalid,
    output logic                                       s_sdu_tready,
    input  logic                          [  US_W-1:0] s_sdu_tdata,
    input  logic                          [US_W/8-1:0] s_sdu_tkeep,
    input  logic                                       s_sdu_tlast,
    input  hbl_xgtc_pkg::hbl_sdu_tuser_t               s_sdu_tuser,
    input  logic                                       dying_gasp,
    input  logic                                       pclk,
    input  logic                                       presetn,
    input  logic                          [      12:0] paddr,
    input  logic                                       psel,
    input  logic                                       penable,
    input  logic                                       pwrite,
    input  logic                          [      31:0] pwdata,
    input  logic                          [       3:0] pstrb,
    input  logic                          [       2:0] pprot,
    output logic                          [      31:0] prdata,
    output logic                                       pready,
    output logic                                       pslverr,
    output logic                                       irq
);

  localparam int unsigned XGEM_TUSER_BITS = $bits(hbl_xgtc_pkg::hbl_xgem_tuser_t);
  localparam int unsigned SDU_REQ_BITS = $bits(hbl_xgtc_pkg::hbl_sdu_req_t);
  localparam int unsigned SDU_TUSER_BITS = $bits(hbl_xgtc_pkg::hbl_sdu_tuser_t);

  logic [XGEM_TUSER_BITS-1:0] xgem_tuser;
  logic [   SDU_REQ_BITS-1:0] request;
  logic [ SDU_TUSER_BITS-1:0] sdu_tuser;

  assign m_xgem_tuser = hbl_xgtc_pkg::hbl_xgem_tuser_t'(xgem_tuser);
  assign sdu_req      = hbl_xgtc_pkg::hbl_sdu_req_t'(request);
  assign sdu_tuser    = SDU_TUSER_BITS'(s_sdu_tuser);

  hbl_onu_build u_netlist (
      .clk_line     (clk_line),
      .rst_line_n   (rst_line_n),
      .line_active  (line_active),
      .rx_data      (rx_data),
      .rx_sd        (rx_sd),
      .rx_slip      (rx_slip),
      .tx_data      (tx_data),
      .tx_en        (tx_en),
      .tx_strobe    (tx_strobe),
      .pps          (pps),
      .tod_sec      (tod_sec),
      .tod_ns       (tod_ns),
      .m_xgem_tvalid(m_xgem_tvalid),
      .m_xgem_tdata (m_xgem_tdata),
      .m_xgem_tkeep (m_xgem_tkeep),
      .m_xgem_tlast (m_xgem_tlast),
      .m_xgem_tuser (xgem_tuser),
      .sdu_req_valid(sdu_req_valid),
      .sdu_req_ready(sdu_req_ready),
      .sdu_req      (request),
      .s_sdu_tvalid (s_sdu_tvalid),
      .s_sdu_tready (s_sdu_tready),
      .s_sdu_tdata  (s_sdu_tdata),
      .s_sdu_tkeep  (s_sdu_tkeep),
      .s_sdu_tlast  (s_sdu_tlast),
      .s_sdu_tuser  (sdu_tuser),
      .dying_gasp   (dying_gasp),
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // link taps

  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   grant_req_valid;
  logic                                   grant_req_ready;
  hbl_pkg::hbl_grant_req_t                grant_req;
  logic                                   grant_rsp_valid;
  hbl_pkg::hbl_grant_rsp_t                grant_rsp;
  logic                                   us_tvalid;
  logic                                   us_tready;
  logic                    [    US_W-1:0] us_tdata;
  logic                    [US_LANES-1:0] us_tkeep;
  logic                                   us_tlast;
  /* verilator lint_on UNUSEDSIGNAL */

  assign grant_req_valid = u_link.grant_req_valid;
  assign grant_req_ready = u_link.grant_req_ready;
  assign grant_req       = u_link.grant_req;
  assign grant_rsp_valid = u_link.grant_rsp_valid;
  assign grant_rsp       = u_link.grant_rsp;
  assign us_tvalid       = u_link.us_tvalid;
  assign us_tready       = u_link.us_tready;
  assign us_tdata        = u_link.us_tdata;
  assign us_tkeep        = u_link.us_tkeep;
  assign us_tlast        = u_link.us_tlast;

  hbl_onu #(
      .Cfg(Cfg)
  ) u_link (
      .clk_line     (clk_line),
      .rst_line_n   (rst_line_n),
      .line_active  (),
      .rx_data      (rx_data),
      .rx_sd        (rx_sd),
      .rx_slip      (),
      .tx_data      (),
      .tx_en        (),
      .tx_strobe    (tx_strobe),
      .pps          (),
      .tod_sec      (),
      .tod_ns       (),
      .m_xgem_tvalid(),
      .m_xgem_tdata (),
      .m_xgem_tkeep (),
      .m_xgem_tlast (),
      .m_xgem_tuser (),
      .sdu_req_valid(),
      .sdu_req_ready(sdu_req_ready),
      .sdu_req      (),
      .s_sdu_tvalid (s_sdu_tvalid),
      .s_sdu_tready (),
      .s_sdu_tdata  (s_sdu_tdata),
      .s_sdu_tkeep  (s_sdu_tkeep),
      .s_sdu_tlast  (s_sdu_tlast),
      .s_sdu_tuser  (s_sdu_tuser),
      .dying_gasp   (dying_gasp),
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (),
      .pready       (),
      .pslverr      (),
      .irq          ()
  );

endmodule
