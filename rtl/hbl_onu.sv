module hbl_onu #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type xgem_tuser_t = hbl_xgtc_pkg::hbl_xgem_tuser_t,
    parameter type sdu_req_t = hbl_xgtc_pkg::hbl_sdu_req_t,
    parameter type sdu_tuser_t = hbl_xgtc_pkg::hbl_sdu_tuser_t,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width
) (
    // line domain
    input  logic                     clk_line,
    input  logic                     rst_line_n,
    output logic                     line_active,
    // SerDes receive
    input  logic        [     W-1:0] rx_data,
    input  logic                     rx_sd,
    output logic                     rx_slip,
    // SerDes transmit
    output logic        [     W-1:0] tx_data,
    output logic        [     W-1:0] tx_en,
    input  logic                     tx_strobe,
    // time of day
    output logic                     pps,
    output logic        [      47:0] tod_sec,
    output logic        [      29:0] tod_ns,
    // XGEM stream
    output logic                     m_xgem_tvalid,
    output logic        [     W-1:0] m_xgem_tdata,
    output logic        [   W/8-1:0] m_xgem_tkeep,
    output logic                     m_xgem_tlast,
    output xgem_tuser_t              m_xgem_tuser,
    // SDU source
    output logic                     sdu_req_valid,
    input  logic                     sdu_req_ready,
    output sdu_req_t                 sdu_req,
    input  logic                     s_sdu_tvalid,
    output logic                     s_sdu_tready,
    input  logic        [  US_W-1:0] s_sdu_tdata,
    input  logic        [US_W/8-1:0] s_sdu_tkeep,
    input  logic                     s_sdu_tlast,
    input  sdu_tuser_t               s_sdu_tuser,
    input  logic                     dying_gasp,
    // APB4
    input  logic                     pclk,
    input  logic                     presetn,
    input  logic        [      12:0] paddr,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic        [      31:0] pwdata,
    input  logic        [       3:0] pstrb,
    input  logic        [       2:0] pprot,
    output logic        [      31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq
);

  localparam int unsigned US_LANES = US_W / 32;
  localparam int unsigned BLOCK_BIT = 12;

  typedef hbl_pkg::hbl_grant_req_t grant_req_t;
  typedef hbl_pkg::hbl_grant_rsp_t grant_rsp_t;

  // APB split

  logic        select_xgtc;
  logic        phy_psel;
  logic [31:0] phy_prdata;
  logic        phy_pready;
  logic        phy_pslverr;
  logic        phy_irq;
  logic        xgtc_psel;
  logic [31:0] xgtc_prdata;
  logic        xgtc_pready;
  logic        xgtc_pslverr;
  logic        xgtc_irq;

  assign select_xgtc = paddr[BLOCK_BIT];
  assign phy_psel    = psel && !select_xgtc;
  assign xgtc_psel   = psel && select_xgtc;
  assign prdata      = select_xgtc ? xgtc_prdata : phy_prdata;
  assign pready      = select_xgtc ? xgtc_pready : phy_pready;
  assign pslverr     = select_xgtc ? xgtc_pslverr : phy_pslverr;

  // both interrupts are already in the pclk domain
  assign irq         = phy_irq || xgtc_irq;

  // PHY

  logic                                  ds_tvalid;
  logic                   [       W-1:0] ds_tdata;
  logic                                  ds_tlast;
  hbl_pkg::hbl_ds_tuser_t                ds_tuser;
  logic                                  grant_req_valid;
  logic                                  grant_req_ready;
  grant_req_t                            grant_req;
  logic                                  grant_rsp_valid;
  grant_rsp_t                            grant_rsp;
  logic                                  us_tvalid;
  logic                                  us_tready;
  logic                   [    US_W-1:0] us_tdata;
  logic                   [US_LANES-1:0] us_tkeep;
  logic                                  us_tlast;

  hbl_onu_phy #(
      .Cfg        (Cfg),
      .grant_req_t(grant_req_t),
      .grant_rsp_t(grant_rsp_t)
  ) u_onu_phy (
      .clk_line       (clk_line),
      .rst_line_n     (rst_line_n),
      .line_active    (line_active),
      .rx_data        (rx_data),
      .rx_sd          (rx_sd),
      .rx_slip        (rx_slip),
      .tx_data        (tx_data),
      .tx_en          (tx_en),
      .tx_strobe      (tx_strobe),
      .m_axis_tvalid  (ds_tvalid),
      .m_axis_tdata   (ds_tdata),
      .m_axis_tlast   (ds_tlast),
      .m_axis_tuser   (ds_tuser),
      .grant_req_valid(grant_req_valid),
      .grant_req_ready(grant_req_ready),
      .grant_req      (grant_req),
      .grant_rsp_valid(grant_rsp_valid),
      .grant_rsp      (grant_rsp),
      .s_axis_tvalid  (us_tvalid),
      .s_axis_tready  (us_tready),
      .s_axis_tdata   (us_tdata),
      .s_axis_tkeep   (us_tkeep),
      .s_axis_tlast   (us_tlast),
      .pps            (pps),
      .tod_sec        (tod_sec),
      .tod_ns         (tod_ns),
      .pclk           (pclk),
      .presetn        (presetn),
      .paddr          (paddr[BLOCK_BIT-1:0]),
      .psel           (phy_psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (phy_prdata),
      .pready         (phy_pready),
      .pslverr        (phy_pslverr),
      .irq            (phy_irq)
  );

  // framing sublayer

  hbl_xgtc #(
      .Cfg         (Cfg),
      .grant_req_t (grant_req_t),
      .grant_rsp_t (grant_rsp_t),
      .xgem_tuser_t(xgem_tuser_t),
      .sdu_req_t   (sdu_req_t),
      .sdu_tuser_t (sdu_tuser_t)
  ) u_xgtc (
      .clk_line       (clk_line),
      .rst_line_n     (rst_line_n),
      .s_ds_tvalid    (ds_tvalid),
      .s_ds_tdata     (ds_tdata),
      .s_ds_tlast     (ds_tlast),
      .s_ds_tuser     (ds_tuser),
      .grant_req_valid(grant_req_valid),
      .grant_req_ready(grant_req_ready),
      .grant_req      (grant_req),
      .grant_rsp_valid(grant_rsp_valid),
      .grant_rsp      (grant_rsp),
      .m_us_tvalid    (us_tvalid),
      .m_us_tready    (us_tready),
      .m_us_tdata     (us_tdata),
      .m_us_tkeep     (us_tkeep),
      .m_us_tlast     (us_tlast),
      .m_xgem_tvalid  (m_xgem_tvalid),
      .m_xgem_tdata   (m_xgem_tdata),
      .m_xgem_tkeep   (m_xgem_tkeep),
      .m_xgem_tlast   (m_xgem_tlast),
      .m_xgem_tuser   (m_xgem_tuser),
      .sdu_req_valid  (sdu_req_valid),
      .sdu_req_ready  (sdu_req_ready),
      .sdu_req        (sdu_req),
      .s_sdu_tvalid   (s_sdu_tvalid),
      .s_sdu_tready   (s_sdu_tready),
      .s_sdu_tdata    (s_sdu_tdata),
      .s_sdu_tkeep    (s_sdu_tkeep),
      .s_sdu_tlast    (s_sdu_tlast),
      .s_sdu_tuser    (s_sdu_tuser),
      .dying_gasp     (dying_gasp),
      .pclk           (pclk),
      .presetn        (presetn),
      .paddr          (paddr[BLOCK_BIT-1:0]),
      .psel           (xgtc_psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (xgtc_prdata),
      .pready         (xgtc_pready),
      .pslverr        (xgtc_pslverr),
      .irq            (xgtc_irq)
  );

`ifndef SYNTHESIS
  ap_one_block_ready :
  assert property (@(posedge pclk) !(phy_pready && xgtc_pready))
  else $error("both blocks answered one access");
`endif

endmodule
