module lint_xgtc_parse #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_XGSPON_W64,
    localparam hbl_pkg::hbl_cfg_t CFG = hbl_pkg::build_cfg(BUILD),
    localparam int unsigned W = CFG.width,
    localparam int unsigned LANES = W / 32
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic                                                              ds_tvalid,
    input  logic                              [                        W-1:0] ds_tdata,
    input  logic                                                              ds_tlast,
    input  hbl_pkg::hbl_ds_tuser_t                                            ds_tuser,
    output hbl_xgtc_pkg::hbl_xgtc_frame_t                                     frame,
    output hbl_xgtc_pkg::hbl_xgtc_unit_t                                      unit,
    output hbl_xgtc_pkg::hbl_xgtc_pay_side_t                                  pay_side,
    output logic                              [                        W-1:0] pay_data,
    output logic                              [                    LANES-1:0] pay_keep,
    output logic                              [                    LANES-1:0] pay_errored,
    output hbl_xgtc_pkg::hbl_parse_event_t                                    parse_events,
    input  logic                              [hbl_xgtc_pkg::ONU_ID_BITS-1:0] onu_id,
    input  logic                                                              onu_id_valid,
    input  logic                                                              rd_en,
    input  logic                              [                          3:0] rd_word,
    output logic                                                              rd_valid,
    output logic                              [                         31:0] rd_data,
    input  logic                                                              pop,
    output logic                              [                          4:0] count,
    output hbl_xgtc_pkg::hbl_ploam_rx_event_t                                 ploam_events
);

  hbl_xgtc_ds_parse #(
      .Cfg(CFG)
  ) u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .ds_tvalid  (ds_tvalid),
      .ds_tdata   (ds_tdata),
      .ds_tlast   (ds_tlast),
      .ds_tuser   (ds_tuser),
      .frame      (frame),
      .unit       (unit),
      .pay_side   (pay_side),
      .pay_data   (pay_data),
      .pay_keep   (pay_keep),
      .pay_errored(pay_errored),
      .events     (parse_events)
  );

  hbl_xgtc_ploam_rx #(
      .Cfg(CFG)
  ) u_ploam_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame       (frame),
      .unit        (unit),
      .onu_id      (onu_id),
      .onu_id_valid(onu_id_valid),
      .rd_en       (rd_en),
      .rd_word     (rd_word),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .pop         (pop),
      .count       (count),
      .events      (ploam_events)
  );

endmodule
