module tb_onu
  import hbl_pkg::*;
#(
    parameter int unsigned BUILD = HBL_BUILD_XGSPON_W64,
    localparam hbl_cfg_t Cfg = build_cfg(BUILD),
    localparam int unsigned W = Cfg.width,
    localparam int unsigned UsW = 2 * Cfg.width,
    localparam int unsigned UsLanes = UsW / 32,
    localparam int unsigned TuserBits = $bits(hbl_pkg::hbl_ds_tuser_t),
    localparam int unsigned GrantReqBits = $bits(hbl_grant_req_t),
    localparam int unsigned GrantRspBits = $bits(hbl_grant_rsp_t),
    localparam int unsigned XgemTuserBits = $bits(hbl_xgtc_pkg::hbl_xgem_tuser_t),
    localparam int unsigned SduTuserBits = $bits(hbl_xgtc_pkg::hbl_sdu_tuser_t),
    localparam int unsigned SduReqBits = $bits(hbl_xgtc_pkg::hbl_sdu_req_t)
) (
    input  logic                     clk_line,
    input  logic                     rst_line_n,
    output logic                     line_active,
    input  logic [            W-1:0] rx_data,
    input  logic                     rx_sd,
    output logic                     rx_slip,
    output logic [            W-1:0] tx_data,
    output logic [            W-1:0] tx_en,
    input  logic                     tx_strobe,
    // the PHY's stream and grant ports stay inside hbl_onu
    output logic                     m_axis_tvalid,
    output logic [            W-1:0] m_axis_tdata,
    output logic                     m_axis_tlast,
    output logic [    TuserBits-1:0] m_axis_tuser,
    input  logic                     grant_req_valid,
    output logic                     grant_req_ready,
    input  logic [ GrantReqBits-1:0] grant_req,
    output logic                     grant_rsp_valid,
    output logic [ GrantRspBits-1:0] grant_rsp,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [          UsW-1:0] s_axis_tdata,
    input  logic [      UsLanes-1:0] s_axis_tkeep,
    input  logic                     s_axis_tlast,
    output logic                     m_xgem_tvalid,
    output logic [            W-1:0] m_xgem_tdata,
    output logic [          W/8-1:0] m_xgem_tkeep,
    output logic                     m_xgem_tlast,
    output logic [XgemTuserBits-1:0] m_xgem_tuser,
    // SDU source
    output logic                     sdu_req_valid,
    input  logic                     sdu_req_ready,
    output logic [   SduReqBits-1:0] sdu_req,
    input  logic                     s_sdu_tvalid,
    output logic                     s_sdu_tready,
    input  logic [          UsW-1:0] s_sdu_tdata,
    input  logic [        UsW/8-1:0] s_sdu_tkeep,
    input  logic                     s_sdu_tlast,
    input  logic [ SduTuserBits-1:0] s_sdu_tuser,
    input  logic                     dying_gasp,
    // the grant and payload link inside hbl_onu, for the monitors
    output logic                     link_grant_valid,
    output logic                     link_grant_ready,
    output logic [ GrantReqBits-1:0] link_grant,
    output logic                     link_rsp_valid,
    output logic [ GrantRspBits-1:0] link_rsp,
    output logic                     link_us_tvalid,
    output logic                     link_us_tready,
    output logic [          UsW-1:0] link_us_tdata,
    output logic [      UsLanes-1:0] link_us_tkeep,
    output logic                     link_us_tlast,
    output logic                     pps,
    output logic [             47:0] tod_sec,
    output logic [             29:0] tod_ns,
    input  logic                     pclk,
    input  logic                     presetn,
    input  logic [             12:0] paddr,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [             31:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [             31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq
);

  hbl_xgtc_pkg::hbl_xgem_tuser_t xgem_tuser;
  hbl_xgtc_pkg::hbl_sdu_req_t    sdu_req_struct;

  assign m_xgem_tuser     = XgemTuserBits'(xgem_tuser);
  assign sdu_req          = SduReqBits'(sdu_req_struct);

  // monitor taps on the link between the two blocks
  assign link_grant_valid = u_dut.grant_req_valid;
  assign link_grant_ready = u_dut.grant_req_ready;
  assign link_grant       = GrantReqBits'(u_dut.grant_req);
  assign link_rsp_valid   = u_dut.grant_rsp_valid;
  assign link_rsp         = GrantRspBits'(u_dut.grant_rsp);
  assign link_us_tvalid   = u_dut.us_tvalid;
  assign link_us_tready   = u_dut.us_tready;
  assign link_us_tdata    = u_dut.us_tdata;
  assign link_us_tkeep    = u_dut.us_tkeep;
  assign link_us_tlast    = u_dut.us_tlast;

  // unused harness ports
  assign m_axis_tvalid   = 1'b0;
  assign m_axis_tdata    = '0;
  assign m_axis_tlast    = 1'b0;
  assign m_axis_tuser    = '0;
  assign grant_req_ready = 1'b0;
  assign grant_rsp_valid = 1'b0;
  assign grant_rsp       = '0;
  assign s_axis_tready   = 1'b0;

  // a gate-level run puts the netlist in place of the RTL
`ifdef HBL_GATE
  hbl_onu_gate #(
`else
  hbl_onu #(
`endif
      .Cfg(Cfg)
  ) u_dut (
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
      .sdu_req      (sdu_req_struct),
      .s_sdu_tvalid (s_sdu_tvalid),
      .s_sdu_tready (s_sdu_tready),
      .s_sdu_tdata  (s_sdu_tdata),
      .s_sdu_tkeep  (s_sdu_tkeep),
      .s_sdu_tlast  (s_sdu_tlast),
      .s_sdu_tuser  (hbl_xgtc_pkg::hbl_sdu_tuser_t'(s_sdu_tuser)),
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

endmodule
