module tb_top
  import hbl_pkg::*;
#(
    parameter int unsigned BUILD = HBL_BUILD_XGSPON_W64,
    localparam hbl_cfg_t Cfg = build_cfg(BUILD),
    localparam int unsigned W = Cfg.width,
    localparam int unsigned UsW = 2 * Cfg.width,
    localparam int unsigned UsLanes = UsW / 32,
    localparam int unsigned TuserBits = $bits(hbl_pkg::hbl_ds_tuser_t),
    localparam int unsigned GrantReqBits = $bits(hbl_grant_req_t),
    localparam int unsigned GrantRspBits = $bits(hbl_grant_rsp_t)
) (
    input  logic                    clk_line,
    input  logic                    rst_line_n,
    output logic                    line_active,
    input  logic [           W-1:0] rx_data,
    input  logic                    rx_sd,
    output logic                    rx_slip,
    output logic [           W-1:0] tx_data,
    output logic [           W-1:0] tx_en,
    input  logic                    tx_strobe,
    output logic                    m_axis_tvalid,
    output logic [           W-1:0] m_axis_tdata,
    output logic                    m_axis_tlast,
    output logic [   TuserBits-1:0] m_axis_tuser,
    input  logic                    grant_req_valid,
    output logic                    grant_req_ready,
    input  logic [GrantReqBits-1:0] grant_req,
    output logic                    grant_rsp_valid,
    output logic [GrantRspBits-1:0] grant_rsp,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [         UsW-1:0] s_axis_tdata,
    input  logic [     UsLanes-1:0] s_axis_tkeep,
    input  logic                    s_axis_tlast,
    output logic                    pps,
    output logic [            47:0] tod_sec,
    output logic [            29:0] tod_ns,
    input  logic                    pclk,
    input  logic                    presetn,
    input  logic [            11:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq
);

  hbl_ds_tuser_t  tuser;
  hbl_grant_rsp_t grant_rsp_struct;

  assign m_axis_tuser = TuserBits'(tuser);
  assign grant_rsp    = grant_rsp_struct;

  hbl_onu_phy #(
      .Cfg(Cfg)
  ) u_dut (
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
      .m_axis_tuser   (tuser),
      .grant_req_valid(grant_req_valid),
      .grant_req_ready(grant_req_ready),
      .grant_req      (hbl_grant_req_t'(grant_req)),
      .grant_rsp_valid(grant_rsp_valid),
      .grant_rsp      (grant_rsp_struct),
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
