`include "syn/hbl_onu_ports.svh"

module tb_onu
  import hbl_pkg::*;
#(
    parameter int unsigned BUILD = HBL_BUILD_XGSPON_W64,
    localparam hbl_cfg_t Cfg = build_cfg(BUILD),
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * Cfg.width,
    localparam int unsigned US_LANES = US_W / 32,
    localparam int unsigned GRANT_REQ_BITS = $bits(hbl_grant_req_t),
    localparam int unsigned GRANT_RSP_BITS = $bits(hbl_grant_rsp_t)
) (
    `HBL_LINE_PORTS,
    // the PHY's stream and grant ports stay inside hbl_onu
    `HBL_PHY_STREAM_PORTS,
    `HBL_XGTC_STREAM_PORTS,
    // the grant and payload link inside hbl_onu, for the monitors
    output logic                      link_grant_valid,
    output logic                      link_grant_ready,
    output logic [GRANT_REQ_BITS-1:0] link_grant,
    output logic                      link_rsp_valid,
    output logic [GRANT_RSP_BITS-1:0] link_rsp,
    output logic                      link_us_tvalid,
    output logic                      link_us_tready,
    output logic [          US_W-1:0] link_us_tdata,
    output logic [      US_LANES-1:0] link_us_tkeep,
    output logic                      link_us_tlast,
    `HBL_TOD_PORTS,
    `HBL_APB_PORTS(13)
);

  // monitor taps on the link between the two blocks
  assign link_grant_valid = u_dut.grant_req_valid;
  assign link_grant_ready = u_dut.grant_req_ready;
  assign link_grant       = GRANT_REQ_BITS'(u_dut.grant_req);
  assign link_rsp_valid   = u_dut.grant_rsp_valid;
  assign link_rsp         = GRANT_RSP_BITS'(u_dut.grant_rsp);
  assign link_us_tvalid   = u_dut.us_tvalid;
  assign link_us_tready   = u_dut.us_tready;
  assign link_us_tdata    = u_dut.us_tdata;
  assign link_us_tkeep    = u_dut.us_tkeep;
  assign link_us_tlast    = u_dut.us_tlast;

  // The key slots at the decryption stage's input. A change is reported at
  // the first edge that sees it, one edge after the edge that made it. A
  // netlist has no such hierarchy.
`ifndef HBL_GATE
  import "DPI-C" function void hbl_key_slot_changed(
    input int slot,
    input int valid,
    input int key_word0,
    input int key_word1,
    input int key_word2,
    input int key_word3
  );

  hbl_xgtc_pkg::hbl_key_slot_t key_slots_seen[hbl_xgtc_pkg::KEY_SLOTS];

  always @(posedge clk_line) begin
    for (int slot = 0; slot < hbl_xgtc_pkg::KEY_SLOTS; slot++) begin
      if (u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot] != key_slots_seen[slot]) begin
        hbl_key_slot_changed(slot, int'(u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot].valid),
                             int'(u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot].key[127:96]),
                             int'(u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot].key[95:64]),
                             int'(u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot].key[63:32]),
                             int'(u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot].key[31:0]));
      end
      key_slots_seen[slot] <= u_dut.u_xgtc.u_xgem_decrypt.key_slots[slot];
    end
  end

  // Payload beats at the receiver's input and XGEM beats at the stage's
  // input and at the port, for the latency checks. All three are sampled at
  // the same edge, so only their differences matter.
  import "DPI-C" function void hbl_xgem_tap(
    input int point,
    input int first,
    input int last,
    input int keep,
    input int word,
    input int sfc_low
  );

  localparam int unsigned TAP_RX = 0;
  localparam int unsigned TAP_STAGE = 1;
  localparam int unsigned TAP_PORT = 2;

  logic [31:0] rx_sfc_low;
  hbl_xgtc_pkg::hbl_xgem_tuser_t port_user;

  assign port_user = m_xgem_tuser;

  always @(posedge clk_line) begin
    if (u_dut.u_xgtc.u_xgem_rx.frame.valid) begin
      rx_sfc_low <= u_dut.u_xgtc.u_xgem_rx.frame.sfc[31:0];
    end
    if (u_dut.u_xgtc.u_xgem_rx.pay_side.valid) begin
      hbl_xgem_tap(TAP_RX, int'(u_dut.u_xgtc.u_xgem_rx.pay_side.first),
                   int'(u_dut.u_xgtc.u_xgem_rx.pay_side.last), int'(u_dut.u_xgtc.u_xgem_rx.pay_keep),
                   int'(u_dut.u_xgtc.u_xgem_rx.pay_side.start_word), int'(rx_sfc_low));
    end
    if (u_dut.u_xgtc.u_xgem_decrypt.s_tvalid) begin
      hbl_xgem_tap(TAP_STAGE, 0, int'(u_dut.u_xgtc.u_xgem_decrypt.s_tlast),
                   int'(u_dut.u_xgtc.u_xgem_decrypt.s_tkeep),
                   int'(u_dut.u_xgtc.u_xgem_decrypt.s_tuser.hdr_word),
                   int'(u_dut.u_xgtc.u_xgem_decrypt.s_tuser.sfc[31:0]));
    end
    if (m_xgem_tvalid) begin
      hbl_xgem_tap(TAP_PORT, 0, int'(m_xgem_tlast), int'(m_xgem_tkeep),
                   int'(port_user.hdr_word), int'(port_user.sfc[31:0]));
    end
  end
`endif

  // unused harness ports
  assign m_axis_tvalid    = 1'b0;
  assign m_axis_tdata     = '0;
  assign m_axis_tlast     = 1'b0;
  assign m_axis_tuser     = '0;
  assign grant_req_ready  = 1'b0;
  assign grant_rsp_valid  = 1'b0;
  assign grant_rsp        = '0;
  assign s_axis_tready    = 1'b0;

  // a gate-level run puts the netlist in place of the RTL
`ifdef HBL_GATE
  hbl_onu_gate #(
`else
  hbl_onu #(
`endif
      .Cfg(Cfg)
  ) u_dut (
      `HBL_LINE_WIRING,
      `HBL_TOD_WIRING,
      `HBL_XGTC_STREAM_WIRING,
      `HBL_APB_WIRING
  );

endmodule
