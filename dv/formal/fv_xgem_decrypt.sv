module fv_xgem_decrypt #(
    parameter  int unsigned       BUILD = hbl_pkg::HBL_BUILD_RANGE_MIN,
    localparam hbl_pkg::hbl_cfg_t Cfg   = hbl_pkg::build_cfg(BUILD),
    localparam int unsigned       W     = Cfg.width,
    localparam int unsigned       BYTES = W / 8
) (
    input logic                                                           clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input hbl_xgtc_pkg::hbl_key_slot_t      [hbl_xgtc_pkg::KEY_SLOTS-1:0] key_slots,
    input logic                                                           s_tvalid,
    input logic                             [                      W-1:0] s_tdata,
    input logic                             [                  BYTES-1:0] s_tkeep,
    input logic                                                           s_tlast,
    input hbl_xgtc_pkg::hbl_xgem_tuser_t                                  s_tuser,
    input hbl_xgtc_pkg::hbl_key_type_e                                    s_key_type,
    // the receiver's events other than those of the stream
    input hbl_xgtc_pkg::hbl_xgem_rx_event_t                               rx_other
);

  import hbl_xgtc_pkg::*;

  localparam int unsigned LATENCY = XGEM_DECRYPT_LATENCY;
  localparam int unsigned OUT_STAGE = LATENCY - 2;
  localparam int unsigned BYTE_BITS = PLI_BITS + 1;
  localparam int unsigned BLOCK_INDEX_BITS = BYTE_BITS - 4;
  localparam int unsigned MAX_BYTES = (1 << PLI_BITS) - 1;

  typedef logic [BYTE_BITS-1:0] bytes_t;
  typedef logic [BLOCK_INDEX_BITS-1:0] block_index_t;
  typedef logic [AES_BLOCK_BITS-1:0] block_t;

  // the stage with the stand-in cipher

  hbl_xgem_rx_event_t rx_events;
  logic m_tvalid;
  logic [W-1:0] m_tdata;
  logic [BYTES-1:0] m_tkeep;
  logic m_tlast;
  hbl_xgem_tuser_t m_tuser;
  hbl_xgem_rx_event_t events;
  hbl_xgem_decrypt_event_t decrypt_events;

  always_comb begin
    rx_events = rx_other;
    rx_events.frame_delivered = s_tvalid && s_tlast;
  end

  hbl_xgem_decrypt #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_slots     (key_slots),
      .s_tvalid      (s_tvalid),
      .s_tdata       (s_tdata),
      .s_tkeep       (s_tkeep),
      .s_tlast       (s_tlast),
      .s_tuser       (s_tuser),
      .s_key_type    (s_key_type),
      .rx_events     (rx_events),
      .m_tvalid      (m_tvalid),
      .m_tdata       (m_tdata),
      .m_tkeep       (m_tkeep),
      .m_tlast       (m_tlast),
      .m_tuser       (m_tuser),
      .events        (events),
      .decrypt_events(decrypt_events)
  );

  function automatic logic [W-1:0] byte_mask(logic [BYTES-1:0] keep);
    logic [W-1:0] mask;
    for (int unsigned i = 0; i < BYTES; i++) begin
      mask[8*i+:8] = {8{keep[i]}};
    end
    return mask;
  endfunction

  // the frame at the input and its outcome

  logic open_q;
  logic first;
  logic [KEY_SLOT_BITS-1:0] first_slot;
  logic first_drop_reserved;
  logic first_drop_type;
  logic first_drop_invalid;
  logic first_decrypt;

  assign first = s_tvalid && !open_q;
  assign first_slot = {s_key_type == HBL_KEY_BROADCAST, s_tuser.key_index == 2'd2};
  assign first_drop_reserved = s_tuser.key_index == 2'd3;
  assign first_drop_type = !first_drop_reserved && s_tuser.key_index != 2'd0 &&
      s_key_type != HBL_KEY_UNICAST && s_key_type != HBL_KEY_BROADCAST;
  assign first_drop_invalid = !first_drop_reserved && !first_drop_type &&
      s_tuser.key_index != 2'd0 && !key_slots[first_slot].valid;
  assign first_decrypt = s_tuser.key_index != 2'd0 && !first_drop_reserved && !first_drop_type &&
      !first_drop_invalid;

  logic frame_drop_reserved_q;
  logic frame_drop_type_q;
  logic frame_drop_invalid_q;
  logic frame_decrypt_q;
  logic [KEY_SLOT_BITS-1:0] frame_slot_q;
  logic [AES_KEY_BITS-1:0] frame_key_q;
  block_t frame_counter_q;
  bytes_t bytes_q;
  block_index_t launches_q;

  logic frame_drop_reserved;
  logic frame_drop_type;
  logic frame_drop_invalid;
  logic frame_decrypt;
  logic frame_drop;
  logic [KEY_SLOT_BITS-1:0] frame_slot;
  logic [AES_KEY_BITS-1:0] frame_key;
  block_t frame_counter;
  bytes_t bytes;
  bytes_t bytes_after;
  block_index_t launches;

  assign frame_drop_reserved = first ? first_drop_reserved : frame_drop_reserved_q;
  assign frame_drop_type = first ? first_drop_type : frame_drop_type_q;
  assign frame_drop_invalid = first ? first_drop_invalid : frame_drop_invalid_q;
  assign frame_decrypt = first ? first_decrypt : frame_decrypt_q;
  assign frame_drop = frame_drop_reserved || frame_drop_type || frame_drop_invalid;
  assign frame_slot = first ? first_slot : frame_slot_q;
  assign frame_key = first ? key_slots[first_slot].key : frame_key_q;
  assign frame_counter = first ? initial_counter(s_tuser.sfc, s_tuser.hdr_word) : frame_counter_q;
  assign bytes = first ? '0 : bytes_q;
  assign bytes_after = bytes + bytes_t'($countones(s_tkeep));
  assign launches = first ? '0 : launches_q;

  // payload byte p meets byte p mod 16 of the keystream of block p div 16
  block_index_t block_index;
  block_t expected_block;
  block_t expected_keystream;
  block_t keystream_from_beat;
  logic [W-1:0] expected_word;
  logic [W-1:0] expected_data;
  logic block_start;
  logic expected_launch;
  logic [KEY_SLOTS-1:0] slot_bits;

  assign block_index = bytes[BYTE_BITS-1:4];
  assign block_start = bytes[3:0] == '0;
  assign expected_block = frame_counter + block_t'(block_index);
  assign expected_keystream = expected_block ^ frame_key;
  assign keystream_from_beat = expected_keystream << (8 * bytes[3:0]);
  assign expected_word = keystream_from_beat[AES_BLOCK_BITS-1-:W] & byte_mask(s_tkeep);
  assign expected_data = s_tdata ^ (frame_decrypt ? expected_word : '0);
  assign expected_launch = s_tvalid && frame_decrypt && block_start && s_tkeep != '0;
  assign slot_bits = KEY_SLOTS'(1) << frame_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      frame_drop_reserved_q <= 1'b0;
      frame_drop_type_q <= 1'b0;
      frame_drop_invalid_q <= 1'b0;
      frame_decrypt_q <= 1'b0;
      frame_slot_q <= '0;
      frame_key_q <= '0;
      frame_counter_q <= '0;
      bytes_q <= '0;
      launches_q <= '0;
    end else if (s_tvalid) begin
      open_q <= !s_tlast;
      frame_drop_reserved_q <= frame_drop_reserved;
      frame_drop_type_q <= frame_drop_type;
      frame_drop_invalid_q <= frame_drop_invalid;
      frame_decrypt_q <= frame_decrypt;
      frame_slot_q <= frame_slot;
      frame_key_q <= frame_key;
      frame_counter_q <= frame_counter;
      bytes_q <= bytes_after;
      launches_q <= launches + block_index_t'(u_dut.u_aes.in_valid);
    end
  end

  // the expected port, a fixed latency after the input

  logic [LATENCY-1:0] ref_valid_q;
  logic [LATENCY-1:0] ref_use_q;
  logic [LATENCY-1:0] ref_last_q;
  logic [LATENCY-1:0][W-1:0] ref_data_q;
  logic [LATENCY-1:0][BYTES-1:0] ref_keep_q;
  hbl_xgem_tuser_t [LATENCY-1:0] ref_user_q;
  block_t [LATENCY-1:0] ref_keystream_q;
  hbl_xgem_decrypt_event_t [LATENCY-1:0] ref_events_q;
  hbl_xgem_decrypt_event_t ref_events;

  always_comb begin
    ref_events = '0;
    if (s_tvalid && s_tlast) begin
      ref_events.frame_decrypted = frame_decrypt ? slot_bits : '0;
      ref_events.drop_key_reserved = frame_drop_reserved;
      ref_events.drop_key_invalid = frame_drop_invalid;
      ref_events.drop_key_type = frame_drop_type;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_use_q <= '0;
      ref_last_q <= '0;
      ref_events_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[LATENCY-2:0], s_tvalid && !frame_drop};
      ref_use_q <= {ref_use_q[LATENCY-2:0], s_tvalid && frame_decrypt && s_tkeep != '0};
      ref_last_q <= {ref_last_q[LATENCY-2:0], s_tvalid && s_tlast};
      ref_events_q <= {ref_events_q[LATENCY-2:0], ref_events};
    end
  end

  always_ff @(posedge clk) begin
    ref_data_q <= {ref_data_q[LATENCY-2:0], expected_data};
    ref_keep_q <= {ref_keep_q[LATENCY-2:0], s_tkeep};
    ref_user_q <= {ref_user_q[LATENCY-2:0], s_tuser};
    ref_keystream_q <= {ref_keystream_q[LATENCY-2:0], expected_keystream};
  end

  // Launch and consume: each beat carries the keystream block of its own
  // frame and block index, and the stage must read that block at its output
  // step, whether from the cipher or from the held copy.
  logic [AES_BLOCK_BITS-1:0] stage_block;

  assign stage_block = u_dut.block_words;

  // the block last read at the output step, while its frame is open there
  logic   held_open_q;
  block_t held_keystream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_open_q <= 1'b0;
      held_keystream_q <= '0;
    end else begin
      if (ref_use_q[OUT_STAGE]) begin
        held_keystream_q <= ref_keystream_q[OUT_STAGE];
      end
      if (ref_use_q[OUT_STAGE]) begin
        held_open_q <= !ref_last_q[OUT_STAGE];
      end else if (ref_last_q[OUT_STAGE]) begin
        held_open_q <= 1'b0;
      end
    end
  end

  // the block of the open frame's last byte, while its beats are all past the output step
  block_t open_keystream;

  assign open_keystream = (frame_counter_q + block_t'(bytes_q[BYTE_BITS-1:4])) ^ frame_key_q;

  logic ifc_room;

  assign ifc_room = 15'(frame_counter[IFC_BITS-1:0]) + 15'(block_index) < 15'((1 << IFC_BITS) - 1);

`ifdef FORMAL

  // environment

  // formal runs start from this value, and the first edge is in reset
  /* verilator lint_off PROCASSINIT */
  logic fv_first = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  // the receiver's stream: whole bytes kept on every beat but the last,
  // the first bytes on the last, bytes not kept zero, and IFC + j + 1 below
  // 2^14, so the count after the last block never carries either, and at
  // most 16,383 bytes a frame
  always_comb begin
    if (fv_first) begin
      assume (!rst_n);
    end
    if (s_tvalid) begin
      assume (s_tlast || s_tkeep == '1);
      assume (({s_tkeep[BYTES-2:0], 1'b0} & ~s_tkeep) == '0);
      assume ((s_tdata & ~byte_mask(s_tkeep)) == '0);
      assume (ifc_room);
      assume (bytes_after <= MAX_BYTES);
    end
  end

  // properties

  always_comb begin
    if (rst_n && !fv_first) begin
      p_valid : assert (m_tvalid == ref_valid_q[LATENCY-1]);
      p_data : assert (!m_tvalid || m_tdata == ref_data_q[LATENCY-1]);
      p_side :
      assert (!m_tvalid || (m_tkeep == ref_keep_q[LATENCY-1] &&
          m_tlast == ref_last_q[LATENCY-1] && m_tuser == ref_user_q[LATENCY-1]));
      p_events : assert (decrypt_events == ref_events_q[LATENCY-1]);
      p_delivered : assert (events.frame_delivered == (m_tvalid && m_tlast));
      p_launch : assert (u_dut.u_aes.in_valid == expected_launch);
      p_launch_block :
      assert (!u_dut.u_aes.in_valid ||
          (u_dut.u_aes.in_block == expected_block && u_dut.u_aes.in_key == frame_key));
      p_launch_count :
      assert (!(s_tvalid && s_tlast) ||
          launches + block_index_t'(u_dut.u_aes.in_valid) ==
          (frame_decrypt ? block_index_t'((bytes_after + bytes_t'(15)) >> 4) : '0));
      p_consume : assert (!ref_use_q[OUT_STAGE] || stage_block == ref_keystream_q[OUT_STAGE]);
    end
  end

  // helpers for the induction: the stage's frame and held block against the models

  always_comb begin
    if (rst_n && !fv_first) begin
      h_open : assert (u_dut.in_packet_q == open_q);
      h_action :
      assert (!open_q || (u_dut.action_q ==
          {frame_decrypt_q, frame_drop_reserved_q, frame_drop_invalid_q, frame_drop_type_q}));
      h_slot : assert (!(open_q && frame_decrypt_q) || u_dut.slot_q == frame_slot_q);
      h_key : assert (!(open_q && frame_decrypt_q) || u_dut.key_q == frame_key_q);
      h_phase : assert (!open_q || bytes_q[3:0] == 4'(u_dut.phase_q) * 4'(BYTES));
      h_full : assert (!open_q || bytes_q[$clog2(BYTES)-1:0] == '0);
      h_counter :
      assert (!open_q ||
          u_dut.counter_high_q == frame_counter_q[AES_BLOCK_BITS-1-:AES_BLOCK_BITS/2]);
      h_ifc :
      assert (!open_q || 15'(u_dut.counter_ifc_q) == 15'(frame_counter_q[IFC_BITS-1:0]) +
          (frame_decrypt_q ? 15'((bytes_q + bytes_t'(15)) >> 4) : 15'(0)));
      h_bytes : assert (bytes_q <= BYTE_BITS'(MAX_BYTES));
      h_ifc_room :
      assert (!open_q || 15'(frame_counter_q[IFC_BITS-1:0]) + 15'((bytes_q + bytes_t'(15)) >> 4) <
          15'(1 << IFC_BITS));
      h_launches :
      assert (!open_q || launches_q ==
          (frame_decrypt_q ? block_index_t'((bytes_q + bytes_t'(15)) >> 4) : '0));
      h_counter_halves :
      assert (frame_counter_q[AES_BLOCK_BITS-1-:AES_BLOCK_BITS/2] ==
          frame_counter_q[AES_BLOCK_BITS/2-1:0]);
      h_held : assert (!held_open_q || u_dut.hold_q == held_keystream_q);
      h_held_link :
      assert (!(open_q && frame_decrypt_q && bytes_q[3:0] != '0 && ref_use_q[OUT_STAGE:0] == '0) ||
          (held_open_q && held_keystream_q == open_keystream));
    end
  end

`else

  // the same properties for the simulator

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid == ref_valid_q[LATENCY-1]);

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> m_tdata == ref_data_q[LATENCY-1]);

  a_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> m_tkeep == ref_keep_q[LATENCY-1] && m_tlast == ref_last_q[LATENCY-1] &&
      m_tuser == ref_user_q[LATENCY-1]);

  a_events :
  assert property (@(posedge clk) disable iff (!rst_n) decrypt_events == ref_events_q[LATENCY-1]);

  a_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.frame_delivered == (m_tvalid && m_tlast));

  a_launch :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.u_aes.in_valid == expected_launch);

  a_launch_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_aes.in_valid |->
      u_dut.u_aes.in_block == expected_block && u_dut.u_aes.in_key == frame_key);

  a_launch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && s_tlast |-> launches + block_index_t'(u_dut.u_aes.in_valid) ==
      (frame_decrypt ? block_index_t'((bytes_after + bytes_t'(15)) >> 4) : '0));

  a_consume :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_use_q[OUT_STAGE] |-> stage_block == ref_keystream_q[OUT_STAGE]);

`endif

endmodule
