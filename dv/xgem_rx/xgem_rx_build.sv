module xgem_rx_build #(
    parameter  int unsigned       BUILD = hbl_pkg::HBL_BUILD_XGSPON_W64,
    localparam hbl_pkg::hbl_cfg_t Cfg   = hbl_pkg::build_cfg(BUILD),
    localparam int unsigned       W     = Cfg.width,
    localparam int unsigned       LANES = W / 32
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  hbl_xgtc_pkg::hbl_xgtc_frame_t                         frame,
    input  hbl_xgtc_pkg::hbl_xgtc_pay_side_t                      pay_side,
    input  logic                             [             W-1:0] pay_data,
    input  logic                             [         LANES-1:0] pay_keep,
    input  logic                             [         LANES-1:0] pay_errored,
    input  hbl_xgtc_pkg::hbl_port_entry_t    [Cfg.xgem_ports-1:0] port_table,
    output logic                                                  m_tvalid,
    output logic                             [             W-1:0] m_tdata,
    output logic                             [           W/8-1:0] m_tkeep,
    output logic                                                  m_tlast,
    output hbl_xgtc_pkg::hbl_xgem_tuser_t                         m_tuser,
    output hbl_xgtc_pkg::hbl_key_type_e                           m_key_type,
    output hbl_xgtc_pkg::hbl_xgem_rx_event_t                      events
);

  hbl_xgem_rx #(
      .Cfg(Cfg)
  ) u_xgem_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame      (frame),
      .pay_side   (pay_side),
      .pay_data   (pay_data),
      .pay_keep   (pay_keep),
      .pay_errored(pay_errored),
      .port_table (port_table),
      .m_tvalid   (m_tvalid),
      .m_tdata    (m_tdata),
      .m_tkeep    (m_tkeep),
      .m_tlast    (m_tlast),
      .m_tuser    (m_tuser),
      .m_key_type (m_key_type),
      .events     (events)
  );

endmodule
