module hbl_onu_build #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_XGSPON_W64,
    localparam hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::build_cfg(BUILD),
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned XGEM_TUSER_BITS = $bits(hbl_xgtc_pkg::hbl_xgem_tuser_t),
    localparam int unsigned SDU_REQ_BITS = $bits(hbl_xgtc_pkg::hbl_sdu_req_t),
    localparam int unsigned SDU_TUSER_BITS = $bits(hbl_xgtc_pkg::hbl_sdu_tuser_t)
) (
    input  logic                       clk_line,
    input  logic                       rst_line_n,
    // the synchronized line reset, also read by disable iff in assertions
    /* verilator lint_off SYNCASYNCNET */
    output logic                       line_active,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [              W-1:0] rx_data,
    input  logic                       rx_sd,
    output logic                       rx_slip,
    output logic [              W-1:0] tx_data,
    output logic [              W-1:0] tx_en,
    input  logic                       tx_strobe,
    output logic                       pps,
    output logic [               47:0] tod_sec,
    output logic [               29:0] tod_ns,
    output logic                       m_xgem_tvalid,
    output logic [              W-1:0] m_xgem_tdata,
    output logic [            W/8-1:0] m_xgem_tkeep,
    output logic                       m_xgem_tlast,
    output logic [XGEM_TUSER_BITS-1:0] m_xgem_tuser,
    output logic                       sdu_req_valid,
    input  logic                       sdu_req_ready,
    output logic [   SDU_REQ_BITS-1:0] sdu_req,
    input  logic                       s_sdu_tvalid,
    output logic                       s_sdu_tready,
    input  logic [           US_W-1:0] s_sdu_tdata,
    input  logic [         US_W/8-1:0] s_sdu_tkeep,
    input  logic                       s_sdu_tlast,
    input  logic [ SDU_TUSER_BITS-1:0] s_sdu_tuser,
    input  logic                       dying_gasp,
    input  logic                       pclk,
    input  logic                       presetn,
    input  logic [               12:0] paddr,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic [               31:0] pwdata,
    input  logic [                3:0] pstrb,
    input  logic [                2:0] pprot,
    output logic [               31:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq
);

  if (BUILD >= hbl_pkg::HBL_BUILDS) begin : g_bad_build
    $error("BUILD %0d is not in the build table", BUILD);
  end

  hbl_xgtc_pkg::hbl_xgem_tuser_t xgem_tuser;
  hbl_xgtc_pkg::hbl_sdu_req_t    request;
  hbl_xgtc_pkg::hbl_sdu_tuser_t  sdu_tuser;

  assign m_xgem_tuser = xgem_tuser;
  assign sdu_req      = request;
  assign sdu_tuser    = s_sdu_tuser;

  hbl_onu #(
      .Cfg(Cfg)
  ) u_onu (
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

endmodule
