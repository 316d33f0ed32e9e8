// Stands in for the RTL top in the top-level harness, with the synthesized
// netlist of the build wrapper inside, so it takes the RTL top's name. The
// netlist has plain vector ports and no parameters, so Cfg must be the
// configuration it was synthesized for.
/* verilator lint_off DECLFILENAME */
module hbl_onu_phy #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type grant_req_t = hbl_pkg::hbl_grant_req_t,
    parameter type grant_rsp_t = hbl_pkg::hbl_grant_rsp_t,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned US_LANES = US_W / 32
) (
    // line domain
    input  logic                                  clk_line,
    input  logic                                  rst_line_n,
    output logic                                  line_active,
    // SerDes receive
    input  logic                   [       W-1:0] rx_data,
    input  logic                                  rx_sd,
    output logic                                  rx_slip,
    // SerDes transmit
    output logic                   [       W-1:0] tx_data,
    output logic                   [       W-1:0] tx_en,
    input  logic                                  tx_strobe,
    // downstream XGTC frame
    output logic                                  m_axis_tvalid,
    output logic                   [       W-1:0] m_axis_tdata,
    output logic                                  m_axis_tlast,
    output hbl_pkg::hbl_ds_tuser_t                m_axis_tuser,
    // upstream grants
    input  logic                                  grant_req_valid,
    output logic                                  grant_req_ready,
    input  grant_req_t                            grant_req,
    output logic                                  grant_rsp_valid,
    output grant_rsp_t                            grant_rsp,
    // upstream payload
    input  logic                                  s_axis_tvalid,
    output logic                                  s_axis_tready,
    input  logic                   [    US_W-1:0] s_axis_tdata,
    input  logic                   [US_LANES-1:0] s_axis_tkeep,
    input  logic                                  s_axis_tlast,
    // time of day
    output logic                                  pps,
    output logic                   [        47:0] tod_sec,
    output logic                   [        29:0] tod_ns,
    // APB4
    input  logic                                  pclk,
    input  logic                                  presetn,
    input  logic                   [        11:0] paddr,
    input  logic                                  psel,
    input  logic                                  penable,
    input  logic                                  pwrite,
    input  logic                   [        31:0] pwdata,
    input  logic                   [         3:0] pstrb,
    input  logic                   [         2:0] pprot,
    output logic                   [        31:0] prdata,
    output logic                                  pready,
    output logic                                  pslverr,
    output logic                                  irq
);

  hbl_onu_phy_build u_netlist (
      .clk_line       (clk_line),
      .rst_line_n     (rst_line_n),
      .line_active    (line_active),
      .rx_data        (rx_data),
      .rx_sd          (rx_sd),
      .rx_slip        (rx_slip),
      .tx_data        (tx_data),
      .tx_en          (tx_en),
      .tx_strobe      (tx_strobe),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .grant_req_valid(grant_req_valid),
      .grant_req_ready(grant_req_ready),
      .grant_req      (grant_req),
      .grant_rsp_valid(grant_rsp_valid),
      .grant_rsp      (grant_rsp),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .pps            (pps),
      .tod_sec        (tod_sec),
      .tod_ns         (tod_ns),
      .pclk           (pclk),
      .presetn        (presetn),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

endmodule
/* verilator lint_on DECLFILENAME */
