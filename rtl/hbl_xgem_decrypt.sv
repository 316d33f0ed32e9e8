module hbl_xgem_decrypt #(
    parameter  hbl_pkg::hbl_cfg_t Cfg     = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter  type               tuser_t = hbl_xgtc_pkg::hbl_xgem_tuser_t,
    localparam int unsigned       W       = Cfg.width
) (
    input  logic                                                                clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  hbl_xgtc_pkg::hbl_key_slot_t           [hbl_xgtc_pkg::KEY_SLOTS-1:0] key_slots,
    input  logic                                                                s_tvalid,
    input  logic                                  [                      W-1:0] s_tdata,
    input  logic                                  [                    W/8-1:0] s_tkeep,
    input  logic                                                                s_tlast,
    input  tuser_t                                                              s_tuser,
    input  hbl_xgtc_pkg::hbl_key_type_e                                         s_key_type,
    // the receiver's delivered and errored events serve the checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input  hbl_xgtc_pkg::hbl_xgem_rx_event_t                                    rx_events,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                                m_tvalid,
    output logic                                  [                      W-1:0] m_tdata,
    output logic                                  [                    W/8-1:0] m_tkeep,
    output logic                                                                m_tlast,
    output tuser_t                                                              m_tuser,
    output hbl_xgtc_pkg::hbl_xgem_rx_event_t                                    events,
    output hbl_xgtc_pkg::hbl_xgem_decrypt_event_t                               decrypt_events
);

  import hbl_xgtc_pkg::*;

  localparam int unsigned BYTES = W / 8;
  localparam int unsigned BLOCK_BEATS = AES_BLOCK_BYTES / BYTES;
  localparam int unsigned PHASE_BITS = $clog2(BLOCK_BEATS);
  localparam int unsigned DELAY = XGEM_DECRYPT_LATENCY - 1;
  localparam int unsigned HALF_BITS = AES_BLOCK_BITS / 2;

  if (BLOCK_BEATS < 2 || BLOCK_BEATS * BYTES != AES_BLOCK_BYTES) begin : g_bad_width
    $error("the decryption stage takes W = 32 or 64");
  end

  if (DELAY != AES_LATENCY) begin : g_bad_latency
    $error("the keystream must reach the output stage with its beat");
  end

  typedef logic [PHASE_BITS-1:0] phase_t;
  typedef logic [KEY_SLOT_BITS-1:0] slot_t;
  typedef logic [IFC_BITS-1:0] ifc_t;

  localparam phase_t LAST_PHASE = phase_t'(BLOCK_BEATS - 1);

  // what happens to a frame, decided at its first beat
  typedef struct packed {
    logic decrypt;
    logic drop_key_reserved;
    logic drop_key_invalid;
    logic drop_key_type;
  } action_t;

  typedef struct packed {
    logic    valid;
    logic    last;
    action_t action;
    slot_t   slot;
    logic    launched;
    phase_t  phase;
  } ctrl_t;

  typedef struct packed {
    logic [W-1:0]     data;
    logic [BYTES-1:0] keep;
    hbl_xgem_tuser_t  tuser;
  } beat_t;

  function automatic logic [W-1:0] byte_mask(logic [BYTES-1:0] keep);
    logic [W-1:0] mask;
    for (int unsigned i = 0; i < BYTES; i++) begin
      mask[8*i+:8] = {8{keep[i]}};
    end
    return mask;
  endfunction

  // frame state at the input

  hbl_xgem_tuser_t in_user;
  logic in_packet_q;
  logic in_first;

  assign in_user  = hbl_xgem_tuser_t'(s_tuser);
  assign in_first = s_tvalid && !in_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (s_tvalid) begin
      in_packet_q <= !s_tlast;
    end
  end

  // key choice and action at the first beat

  slot_t first_slot;
  hbl_key_slot_t first_entry;
  action_t first_action;

  assign first_slot  = key_slot(s_key_type, in_user.key_index);
  assign first_entry = key_slots[first_slot];

  always_comb begin
    first_action = '0;
    if (in_user.key_index == KEY_INDEX_RESERVED) begin
      first_action.drop_key_reserved = 1'b1;
    end else if (in_user.key_index != KEY_INDEX_CLEAR) begin
      if (s_key_type == HBL_KEY_NONE || s_key_type == HBL_KEY_RESERVED) begin
        first_action.drop_key_type = 1'b1;
      end else if (!first_entry.valid) begin
        first_action.drop_key_invalid = 1'b1;
      end else begin
        first_action.decrypt = 1'b1;
      end
    end
  end

  action_t action_q;
  slot_t slot_q;
  logic [AES_KEY_BITS-1:0] key_q;
  phase_t phase_q;

  action_t action;
  slot_t slot;
  logic [AES_KEY_BITS-1:0] key;
  phase_t phase;

  assign action = in_first ? first_action : action_q;
  assign slot   = in_first ? first_slot : slot_q;
  assign key    = in_first ? first_entry.key : key_q;
  assign phase  = in_first ? '0 : phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_q <= '0;
      slot_q   <= '0;
      phase_q  <= '0;
    end else if (s_tvalid) begin
      action_q <= action;
      slot_q   <= slot;
      phase_q  <= phase + phase_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (in_first) begin
      key_q <= first_entry.key;
    end
  end

  // counter blocks: the initial block, then one more for each block launched

  logic launch;
  logic [AES_BLOCK_BITS-1:0] first_block;
  logic [HALF_BITS-1:0] counter_high_q;
  ifc_t counter_ifc_q;
  logic [AES_BLOCK_BITS-1:0] block;

  assign launch = s_tvalid && action.decrypt && (phase == '0) && (s_tkeep != '0);
  assign first_block = initial_counter(in_user.sfc, in_user.hdr_word);

  // IFC + j stays below 2^14, so the add never leaves the IFC field
  always_comb begin
    if (in_first) begin
      block = first_block;
    end else begin
      block = {counter_high_q, counter_high_q[HALF_BITS-1:IFC_BITS], counter_ifc_q};
    end
  end

  always_ff @(posedge clk) begin
    if (in_first) begin
      counter_high_q <= first_block[AES_BLOCK_BITS-1-:HALF_BITS];
    end
    if (s_tvalid) begin
      counter_ifc_q <= block[IFC_BITS-1:0] + ifc_t'(launch);
    end
  end

  // keystream

  logic keystream_valid;
  logic [AES_BLOCK_BITS-1:0] keystream;

  hbl_aes128 u_aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_block (block),
      .in_key   (key),
      .out_valid(keystream_valid),
      .out_block(keystream)
  );

  // the beats wait beside the core

  ctrl_t in_ctrl;
  beat_t in_beat;
  ctrl_t [DELAY-1:0] ctrl_q;
  beat_t [DELAY-1:0] beat_q;

  always_comb begin
    in_ctrl.valid = s_tvalid;
    in_ctrl.last = s_tlast;
    in_ctrl.action = action;
    in_ctrl.slot = slot;
    in_ctrl.launched = launch;
    in_ctrl.phase = phase;
    in_beat.data = s_tdata;
    in_beat.keep = s_tkeep;
    in_beat.tuser = in_user;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= {ctrl_q[DELAY-2:0], in_ctrl};
    end
  end

  always_ff @(posedge clk) begin
    beat_q <= {beat_q[DELAY-2:0], in_beat};
  end

  ctrl_t out_ctrl;
  beat_t out_beat;
  logic  out_pass;

  assign out_ctrl = ctrl_q[DELAY-1];
  assign out_beat = beat_q[DELAY-1];
  assign out_pass = out_ctrl.valid && !out_ctrl.action.drop_key_reserved &&
      !out_ctrl.action.drop_key_invalid && !out_ctrl.action.drop_key_type;

  // A block's first beat reads the core's output and its later beats read
  // the held copy. The next block leaves the core with its own first beat,
  // which follows them, so one copy is enough.
  logic [AES_BLOCK_BITS-1:0] hold_q;
  logic [BLOCK_BEATS-1:0][W-1:0] block_words;
  logic [W-1:0] key_word;

  always_ff @(posedge clk) begin
    if (keystream_valid) begin
      hold_q <= keystream;
    end
  end

  assign block_words = out_ctrl.launched ? keystream : hold_q;

  always_comb begin
    key_word = '0;
    if (out_ctrl.action.decrypt) begin
      key_word = block_words[LAST_PHASE-out_ctrl.phase] & byte_mask(out_beat.keep);
    end
  end

  // port and events

  logic delivered_q;
  logic errored_q;
  hbl_xgem_decrypt_event_t decrypt_events_next;

  always_comb begin
    decrypt_events_next = '0;
    if (out_ctrl.valid && out_ctrl.last) begin
      if (out_ctrl.action.decrypt) begin
        decrypt_events_next.frame_decrypted[out_ctrl.slot] = 1'b1;
      end
      decrypt_events_next.drop_key_reserved = out_ctrl.action.drop_key_reserved;
      decrypt_events_next.drop_key_invalid  = out_ctrl.action.drop_key_invalid;
      decrypt_events_next.drop_key_type     = out_ctrl.action.drop_key_type;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_tvalid       <= 1'b0;
      delivered_q    <= 1'b0;
      errored_q      <= 1'b0;
      decrypt_events <= '0;
    end else begin
      m_tvalid       <= out_pass;
      delivered_q    <= out_pass && out_ctrl.last;
      errored_q      <= out_pass && out_ctrl.last && out_beat.tuser.errored;
      decrypt_events <= decrypt_events_next;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pass) begin
      m_tdata <= out_beat.data ^ key_word;
      m_tkeep <= out_beat.keep;
      m_tlast <= out_ctrl.last;
      m_tuser <= tuser_t'(out_beat.tuser);
    end
  end

  // the receiver's events but those of the stream, which follow the port
  always_comb begin
    events = rx_events;
    events.frame_delivered = delivered_q;
    events.frame_errored = errored_q;
  end

`ifndef SYNTHESIS
  // checks

  localparam int unsigned LATENCY = XGEM_DECRYPT_LATENCY;
  localparam int unsigned FRAME_BYTE_BITS = PLI_BITS + 1;
  localparam int unsigned BLOCK_OFFSET_BITS = $clog2(AES_BLOCK_BYTES);
  localparam int unsigned BLOCK_COUNT_BITS = FRAME_BYTE_BITS - BLOCK_OFFSET_BITS;
  localparam int unsigned SEQ_BITS = 8;

  typedef logic [FRAME_BYTE_BITS-1:0] frame_bytes_t;
  typedef logic [BLOCK_COUNT_BITS-1:0] block_count_t;
  typedef logic [SEQ_BITS-1:0] seq_t;

  // the frame's outcome and bytes as the input shows them

  logic check_drop_q;
  logic check_decrypt_q;
  logic [AES_KEY_BITS-1:0] check_key_q;
  frame_bytes_t check_bytes_q;
  block_count_t check_launches_q;
  logic check_drop;
  logic check_decrypt;
  logic [AES_KEY_BITS-1:0] check_key;
  frame_bytes_t check_bytes;
  frame_bytes_t check_bytes_after;
  block_count_t check_launches;
  block_count_t check_launches_after;
  logic check_block_start;
  block_count_t check_block;

  assign check_drop = in_first ? (in_user.key_index == KEY_INDEX_RESERVED ||
      (in_user.key_index != KEY_INDEX_CLEAR &&
      (!(s_key_type inside {HBL_KEY_UNICAST, HBL_KEY_BROADCAST}) ||
       !key_slots[{s_key_type == HBL_KEY_BROADCAST, in_user.key_index == KEY_INDEX_SECOND}].valid)))
      : check_drop_q;
  assign check_decrypt = in_first ? (in_user.key_index != KEY_INDEX_CLEAR && !check_drop) : check_decrypt_q;
  assign check_key = in_first ?
      key_slots[{s_key_type == HBL_KEY_BROADCAST, in_user.key_index == KEY_INDEX_SECOND}].key : check_key_q;
  assign check_bytes = in_first ? '0 : check_bytes_q;
  assign check_bytes_after = check_bytes + frame_bytes_t'($countones(s_tkeep));
  assign check_launches = in_first ? '0 : check_launches_q;
  assign check_launches_after = check_launches + block_count_t'(launch);
  assign check_block_start = check_bytes[BLOCK_OFFSET_BITS-1:0] == '0;
  assign check_block = check_bytes[FRAME_BYTE_BITS-1:BLOCK_OFFSET_BITS];

  always_ff @(posedge clk) begin
    if (s_tvalid) begin
      check_drop_q <= check_drop;
      check_decrypt_q <= check_decrypt;
      check_key_q <= check_key;
      check_bytes_q <= check_bytes_after;
      check_launches_q <= check_launches_after;
    end
  end

  // launch and consume counts: every block launched takes the next number,
  // and every beat carries the number of its block's launch
  seq_t launch_count_q;
  seq_t consume_count_q;
  seq_t beat_seq;
  seq_t [LATENCY-1:0] seq_q;
  phase_t [LATENCY-1:0] check_phase_q;
  logic [LATENCY-1:0] check_use_q;
  logic [LATENCY-1:0] check_drop_beat_q;
  logic [LATENCY-1:0] check_clear_q;
  logic [LATENCY-1:0][W-1:0] check_data_q;
  logic [LATENCY-1:0] check_valid_q;
  logic [LATENCY-1:0][BYTES+1+$bits(tuser_t)-1:0] check_side_q;
  seq_t consume_seq;
  logic [AES_BLOCK_BITS-1:0] check_keystream_q;
  logic [AES_BLOCK_BITS-1:0] check_keystream;

  assign check_keystream = keystream_valid ? keystream : check_keystream_q;

  assign beat_seq = check_block_start ? launch_count_q : launch_count_q - seq_t'(1);
  assign consume_seq = consume_count_q + seq_t'(keystream_valid) - seq_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_count_q <= '0;
      consume_count_q <= '0;
      check_use_q <= '0;
      check_drop_beat_q <= '0;
      check_clear_q <= '0;
      check_valid_q <= '0;
    end else begin
      launch_count_q <= launch_count_q + seq_t'(launch);
      consume_count_q <= consume_count_q + seq_t'(keystream_valid);
      check_use_q <= {check_use_q[LATENCY-2:0], s_tvalid && check_decrypt && s_tkeep != '0};
      check_drop_beat_q <= {check_drop_beat_q[LATENCY-2:0], s_tvalid && check_drop};
      check_clear_q <= {check_clear_q[LATENCY-2:0], s_tvalid && !check_drop && !check_decrypt};
      check_valid_q <= {check_valid_q[LATENCY-2:0], s_tvalid};
    end
  end

  always_ff @(posedge clk) begin
    seq_q <= {seq_q[LATENCY-2:0], beat_seq};
    check_phase_q <= {
      check_phase_q[LATENCY-2:0], phase_t'(check_bytes[BLOCK_OFFSET_BITS-1:0] >> $clog2(BYTES))
    };
    check_data_q <= {check_data_q[LATENCY-2:0], s_tdata};
    check_keystream_q <= check_keystream;
    check_side_q <= {check_side_q[LATENCY-2:0], {s_tkeep, s_tlast, s_tuser}};
  end

  ap_tuser_width :
  assert property (@(posedge clk) $bits(tuser_t) == $bits(hbl_xgem_tuser_t))
  else $error("tuser_t is not the width of the XGEM stream's user bits");

  ap_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid |-> ##LATENCY (m_tvalid != check_drop_beat_q[LATENCY-1]))
  else $error("a beat did not leave, or was not dropped, %0d cycles after it came in", LATENCY);

  ap_leaves_with_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> check_valid_q[LATENCY-1] && {m_tkeep, m_tlast, m_tuser} == check_side_q[LATENCY-1])
  else $error("a beat left without its input beat, keep, last or user bits");

  ap_clear_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_clear_q[LATENCY-1] |-> m_tdata == check_data_q[LATENCY-1])
  else $error("a frame with key index 0 changed");

  ap_dropped_silent :
  assert property (@(posedge clk) disable iff (!rst_n) check_drop_beat_q[LATENCY-1] |-> !m_tvalid)
  else $error("a beat of a dropped frame left");

  ap_launch_block_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> s_tvalid && check_decrypt && check_block_start && s_tkeep != '0)
  else $error("a launch at a beat that starts no block or keeps no byte");

  ap_block_launched :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && check_decrypt && check_block_start && s_tkeep != '0 |-> launch)
  else $error("a block of a decrypted frame without its launch");

  ap_launches_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && s_tlast |-> check_launches_after == (check_decrypt ?
      block_count_t'((check_bytes_after + frame_bytes_t'(AES_BLOCK_BYTES - 1)) >> BLOCK_OFFSET_BITS) : '0))
  else $error("a frame's launches differ from its 16-byte blocks");

  ap_counter_block :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> block == initial_counter(
      in_user.sfc, in_user.hdr_word
  ) + AES_BLOCK_BITS'(check_block) && key == check_key)
  else $error("a block launched with the wrong counter or key");

  ap_ifc_no_carry :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> block[IFC_BITS-1:0] != '1)
  else $error("the counter's IFC field would carry into the SFC");

  ap_keystream_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) keystream_valid == out_ctrl.launched)
  else $error("keystream out of step with its launching beat");

  ap_keystream_of_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_use_q[LATENCY-2] |-> consume_seq == seq_q[LATENCY-2] && block_words == check_keystream)
  else $error("a beat met the keystream of another block");

  ap_keystream_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_use_q[LATENCY-2] |-> out_ctrl.phase == check_phase_q[LATENCY-2])
  else $error("a beat met the wrong bytes of its block's keystream");

  ap_unkept_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> (m_tdata & ~byte_mask(
      m_tkeep
  )) == '0)
  else $error("a byte not kept is not zero");

  ap_frame_leaves_or_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_events.frame_delivered |-> ##LATENCY events.frame_delivered !=
      (decrypt_events.drop_key_reserved || decrypt_events.drop_key_invalid || decrypt_events.drop_key_type))
  else $error("a frame from the receiver neither left nor was dropped");

  ap_receiver_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_events.frame_delivered == (s_tvalid && s_tlast))
  else $error("the receiver's delivered event is not on a last beat");

  ap_one_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        decrypt_events.drop_key_reserved,
        decrypt_events.drop_key_invalid,
        decrypt_events.drop_key_type,
        decrypt_events.frame_decrypted
      }
  ))
  else $error("more than one outcome for a frame");

  ap_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_tvalid, events, decrypt_events}
  ) && (!m_tvalid || !$isunknown(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  )))
  else $error("unknown value on an output");
`endif

endmodule
