module hbl_xgem_rx #(
    parameter  hbl_pkg::hbl_cfg_t Cfg     = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter  type               tuser_t = hbl_xgtc_pkg::hbl_xgem_tuser_t,
    localparam int unsigned       W       = Cfg.width,
    localparam int unsigned       LANES   = W / 32
) (
    input  logic                                                  clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // the payload position comes with the first beat, so the lengths go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  hbl_xgtc_pkg::hbl_xgtc_frame_t                         frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hbl_xgtc_pkg::hbl_xgtc_pay_side_t                      pay_side,
    input  logic                             [             W-1:0] pay_data,
    input  logic                             [         LANES-1:0] pay_keep,
    input  logic                             [         LANES-1:0] pay_errored,
    input  hbl_xgtc_pkg::hbl_port_entry_t    [Cfg.xgem_ports-1:0] port_table,
    output logic                                                  m_tvalid,
    output logic                             [             W-1:0] m_tdata,
    output logic                             [           W/8-1:0] m_tkeep,
    output logic                                                  m_tlast,
    output tuser_t                                                m_tuser,
    output hbl_xgtc_pkg::hbl_key_type_e                           m_key_type,
    output hbl_xgtc_pkg::hbl_xgem_rx_event_t                      events
);

  import hbl_pkg::*;
  import hbl_xgtc_pkg::*;

  localparam int unsigned PORTS = Cfg.xgem_ports;
  localparam int unsigned POS_BITS = XGTC_WORD_BITS;
  localparam int unsigned BYTES = W / 8;
  localparam int unsigned HEC_LATENCY = 4;
  localparam int unsigned MATCH_STAGES = 2;
  localparam int unsigned BEAT_DELAY = HEC_LATENCY + MATCH_STAGES;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_BITS = $clog2(FIFO_DEPTH);
  localparam int unsigned WORD_COUNT_BITS = $clog2(LANES + 2);
  localparam int unsigned BYTE_COUNT_BITS = $clog2(BYTES + 1);
  localparam int unsigned KEY_TYPE_BITS = $bits(hbl_key_type_e);

  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [WORD_COUNT_BITS-1:0] word_count_t;
  typedef logic [BYTE_COUNT_BITS-1:0] byte_count_t;
  typedef logic [FIFO_PTR_BITS-1:0] fifo_ptr_t;
  typedef logic [FIFO_PTR_BITS:0] fifo_count_t;

  localparam pos_t PAYLOAD_END = pos_t'(payload_end_word(Cfg));
  localparam pos_t HDR_WORDS = pos_t'(XGEM_HDR_BYTES / 4);
  localparam int unsigned ALIGN_WORDS = xgem_align_bytes(Cfg) / 4;

  typedef struct packed {
    pos_t                pos;
    pos_t                end_pos;
    logic [PLI_BITS-1:0] pli;
    logic                errored;
    logic                dirty;
  } hdr_tag_t;

  typedef struct packed {
    logic [PLI_BITS-1:0]       pli;
    logic [KEY_INDEX_BITS-1:0] key_index;
    logic [PORT_ID_BITS-1:0]   port_id;
    logic [OPTIONS_BITS-1:0]   options;
    logic                      lf;
  } hdr_field_t;

  typedef struct packed {
    logic [PORT_ID_BITS-1:0]   port_id;
    logic [KEY_INDEX_BITS-1:0] key_index;
    logic [OPTIONS_BITS-1:0]   options;
    logic                      lf;
    logic                      omci;
    hbl_key_type_e             key_type;
  } frame_info_t;

  typedef struct packed {
    logic [W-1:0]     data;
    logic [BYTES-1:0] keep;
    logic             last;
    hbl_xgem_tuser_t  tuser;
    hbl_key_type_e    key_type;
  } out_beat_t;

  // SFC of the frame whose payload is arriving

  logic [SFC_BITS-1:0] frame_sfc_q;
  logic [SFC_BITS-1:0] pay_sfc_q;

  always_ff @(posedge clk) begin
    if (frame.valid) begin
      frame_sfc_q <= frame.sfc;
    end
    if (pay_side.valid && pay_side.first) begin
      pay_sfc_q <= frame_sfc_q;
    end
  end

  // delineation

  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic beat_truncated;
  pos_t beat_pos;
  logic [W-1:0] beat_data;
  logic [LANES-1:0] beat_keep;
  logic [LANES-1:0] beat_errored;
  logic hdr_valid;
  logic [63:0] hdr_code;
  hdr_tag_t hdr_tag;

  hbl_xgem_rx_delineate #(
      .Cfg(Cfg)
  ) u_delineate (
      .clk           (clk),
      .rst_n         (rst_n),
      .pay_side      (pay_side),
      .pay_data      (pay_data),
      .pay_keep      (pay_keep),
      .pay_errored   (pay_errored),
      .beat_valid    (beat_valid),
      .beat_first    (beat_first),
      .beat_last     (beat_last),
      .beat_truncated(beat_truncated),
      .beat_pos      (beat_pos),
      .beat_data     (beat_data),
      .beat_keep     (beat_keep),
      .beat_errored  (beat_errored),
      .hdr_valid     (hdr_valid),
      .hdr_code      (hdr_code),
      .hdr_pos       (hdr_tag.pos),
      .hdr_end       (hdr_tag.end_pos),
      .hdr_pli       (hdr_tag.pli),
      .hdr_errored   (hdr_tag.errored),
      .hdr_dirty     (hdr_tag.dirty)
  );

  // full header decode beside the loop

  logic decode_valid;
  hdr_tag_t decode_tag;
  hdr_field_t decode_field;
  logic decode_ok;

  hbl_hec_decoder #(
      .TAG_BITS($bits(hdr_tag_t))
  ) u_hec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_valid),
      .in_tag   (hdr_tag),
      .in_code  (hdr_code),
      .out_valid(decode_valid),
      .out_tag  (decode_tag),
      .out_field(decode_field),
      .out_ok   (decode_ok)
  );

  // Port-ID lookup, compare then reduce

  logic match_valid_q;
  hdr_tag_t match_tag_q;
  hdr_field_t match_field_q;
  logic match_ok_q;
  logic [PORTS-1:0] match_q;
  logic [PORTS-1:0] match_omci_q;
  hbl_key_type_e [PORTS-1:0] match_key_type_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
    end else begin
      match_valid_q <= decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    match_tag_q   <= decode_tag;
    match_field_q <= decode_field;
    match_ok_q    <= decode_ok;
    for (int unsigned i = 0; i < PORTS; i++) begin
      match_q[i] <= port_table[i].valid && (port_table[i].port_id == decode_field.port_id);
      match_omci_q[i] <= port_table[i].omci;
      match_key_type_q[i] <= port_table[i].key_type;
    end
  end

  logic rec_valid;
  // the loop's PLI is only checked against the decoded one
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_tag_t rec_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  hdr_field_t rec_field;
  logic rec_ok;
  logic rec_match;
  logic rec_omci;
  hbl_key_type_e rec_key_type;
  logic [KEY_TYPE_BITS-1:0] match_key_type;

  // several matching entries give the OR of their key types
  always_comb begin
    match_key_type = '0;
    for (int unsigned i = 0; i < PORTS; i++) begin
      match_key_type |= match_q[i] ? match_key_type_q[i] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= match_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    rec_tag   <= match_tag_q;
    rec_field <= match_field_q;
    rec_ok    <= match_ok_q;
    rec_match <= |match_q;
    rec_omci  <= |(match_q & match_omci_q);
    rec_key_type <= hbl_key_type_e'(match_key_type);
  end

  // End of the PLI bytes. In XGS-PON the padding can hold a whole word after
  // them, so the data end is computed apart from the loop's next header.
  pos_t rec_data_end;

  if (ALIGN_WORDS > 1) begin : g_data_end

    pos_t data_end_q;

    always_ff @(posedge clk) begin
      data_end_q <= match_tag_q.pos + HDR_WORDS + pos_t'(match_tag_q.pli[PLI_BITS-1:2]) +
          pos_t'(|match_tag_q.pli[1:0]);
    end

    assign rec_data_end = data_end_q;

  end else begin : g_data_end_same

    assign rec_data_end = rec_tag.end_pos;

  end

  // beats wait for their header's outcome

  logic [BEAT_DELAY-1:0] delay_valid_q;
  logic [BEAT_DELAY-1:0] delay_first_q;
  logic [BEAT_DELAY-1:0] delay_last_q;
  logic [BEAT_DELAY-1:0] delay_truncated_q;
  pos_t [BEAT_DELAY-1:0] delay_pos_q;
  logic [BEAT_DELAY-1:0][W-1:0] delay_data_q;
  logic [BEAT_DELAY-1:0][LANES-1:0] delay_keep_q;
  logic [BEAT_DELAY-1:0][LANES-1:0] delay_errored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q     <= '0;
      delay_first_q     <= '0;
      delay_last_q      <= '0;
      delay_truncated_q <= '0;
    end else begin
      delay_valid_q     <= {delay_valid_q[BEAT_DELAY-2:0], beat_valid};
      delay_first_q     <= {delay_first_q[BEAT_DELAY-2:0], beat_first};
      delay_last_q      <= {delay_last_q[BEAT_DELAY-2:0], beat_last};
      delay_truncated_q <= {delay_truncated_q[BEAT_DELAY-2:0], beat_truncated};
    end
  end

  always_ff @(posedge clk) begin
    delay_pos_q     <= {delay_pos_q[BEAT_DELAY-2:0], beat_pos};
    delay_data_q    <= {delay_data_q[BEAT_DELAY-2:0], beat_data};
    delay_keep_q    <= {delay_keep_q[BEAT_DELAY-2:0], beat_keep};
    delay_errored_q <= {delay_errored_q[BEAT_DELAY-2:0], beat_errored};
  end

  logic d_valid;
  logic d_first;
  logic d_last;
  logic d_truncated;
  pos_t d_pos;

  assign d_valid = delay_valid_q[BEAT_DELAY-1];
  assign d_first = delay_first_q[BEAT_DELAY-1];
  assign d_last = delay_last_q[BEAT_DELAY-1];
  assign d_truncated = delay_truncated_q[BEAT_DELAY-1];
  assign d_pos = delay_pos_q[BEAT_DELAY-1];

  // header outcome

  logic lost_q;
  logic lost;
  logic take;
  logic loss_errored;
  logic loss_hec;
  logic loss_pli;
  logic rec_good;
  logic rec_idle;
  logic rec_deliver;
  logic rec_other;
  logic rec_corrected;

  assign lost = !(d_valid && d_first) && lost_q;
  assign take = rec_valid && !lost;
  assign loss_errored = take && rec_tag.errored;
  assign loss_hec = take && !rec_tag.errored && !rec_ok;
  assign loss_pli = take && !rec_tag.errored && rec_ok && (rec_tag.end_pos > PAYLOAD_END);
  assign rec_good = take && !loss_errored && !loss_hec && !loss_pli;
  assign rec_corrected = take && !rec_tag.errored && rec_ok && rec_tag.dirty;
  assign rec_idle = rec_good && (rec_field.port_id == PORT_ID_IDLE);
  assign rec_deliver = rec_good && !rec_idle && rec_match;
  assign rec_other = rec_good && !rec_idle && !rec_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= lost || loss_errored || loss_hec || loss_pli;
    end
  end

  // the open XGEM frame

  logic cur_deliver_q;
  pos_t cur_pos_q;
  pos_t cur_end_q;
  logic [1:0] cur_tail_q;
  frame_info_t cur_info_q;
  logic [SFC_BITS-1:0] sfc_q;

  logic deliver;
  pos_t start_pos;
  pos_t end_pos;
  logic [1:0] tail;
  frame_info_t info;
  hbl_xgem_tuser_t tuser;

  always_comb begin
    if (rec_valid) begin
      deliver = rec_deliver;
      start_pos = rec_tag.pos + HDR_WORDS;
      end_pos = rec_data_end;
      tail = rec_field.pli[1:0];
      info.port_id = rec_field.port_id;
      info.key_index = rec_field.key_index;
      info.options = rec_field.options;
      info.lf = rec_field.lf;
      info.omci = rec_omci;
      info.key_type = rec_key_type;
      tuser.hdr_word = rec_tag.pos;
    end else begin
      deliver = !(d_valid && d_first) && cur_deliver_q;
      start_pos = cur_pos_q + HDR_WORDS;
      end_pos = cur_end_q;
      tail = cur_tail_q;
      info = cur_info_q;
      tuser.hdr_word = cur_pos_q;
    end
    tuser.port_id = info.port_id;
    tuser.key_index = info.key_index;
    tuser.options = info.options;
    tuser.lf = info.lf;
    tuser.omci = info.omci;
    tuser.sfc = (d_valid && d_first) ? pay_sfc_q : sfc_q;
    tuser.errored = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_deliver_q <= 1'b0;
    end else begin
      cur_deliver_q <= deliver && !(d_valid && d_last);
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      cur_pos_q  <= rec_tag.pos;
      cur_end_q  <= rec_data_end;
      cur_tail_q <= rec_field.pli[1:0];
      cur_info_q <= info;
    end
    if (d_valid && d_first) begin
      sfc_q <= pay_sfc_q;
    end
  end

  // payload words of the open frame in this beat

  logic [LANES-1:0][31:0] word;
  logic [LANES-1:0] word_errored;
  logic [LANES-1:0] word_payload;
  logic [LANES-1:0] word_final;
  word_count_t kept_words;
  logic more_after;
  logic cut;
  logic ending;

  always_comb begin
    kept_words = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      word[j] = delay_data_q[BEAT_DELAY-1][W-1-32*j-:32];
      word_errored[j] = delay_errored_q[BEAT_DELAY-1][LANES-1-j];
      word_payload[j] = d_valid && deliver && delay_keep_q[BEAT_DELAY-1][LANES-1-j] &&
          (d_pos + pos_t'(j) >= start_pos) && (d_pos + pos_t'(j) < end_pos);
      word_final[j] = word_payload[j] && (d_pos + pos_t'(j + 1) == end_pos);
      if (delay_keep_q[BEAT_DELAY-1][LANES-1-j]) begin
        kept_words = word_count_t'(j + 1);
      end
    end
  end

  // a frame still open at the payload's last beat was cut by truncation
  assign more_after = deliver && (end_pos > d_pos + pos_t'(kept_words));
  assign cut = d_valid && d_last && more_after;
  assign ending = (|word_final) || cut;

  // packing: a held word, then this beat's payload words, into up to two beats

  logic hold_valid_q;
  logic [31:0] hold_word_q;
  logic hold_errored_q;
  logic errored_q;

  logic [LANES:0][31:0] seq_word;
  logic [LANES:0] seq_errored;
  word_count_t seq_count;

  logic [LANES-1:0][31:0] aligned_word;
  logic [LANES-1:0] aligned_errored;

  // payload words are contiguous, so shifting out the lanes before the
  // first one lines them up
  always_comb begin
    aligned_word = '0;
    aligned_errored = '0;
    seq_count = word_count_t'(hold_valid_q);
    for (int unsigned f = LANES; f > 0; f--) begin
      if (word_payload[f-1]) begin
        for (int unsigned i = 0; i + f - 1 < LANES; i++) begin
          aligned_word[i] = word[i+f-1];
          aligned_errored[i] = word_errored[i+f-1];
        end
      end
    end
    for (int unsigned j = 0; j < LANES; j++) begin
      seq_count = seq_count + word_count_t'(word_payload[j]);
    end
    // element 0 is the earliest word
    if (hold_valid_q) begin
      seq_word = {aligned_word, hold_word_q};
      seq_errored = {aligned_errored, hold_errored_q};
    end else begin
      seq_word = {32'd0, aligned_word};
      seq_errored = {1'b0, aligned_errored};
    end
  end

  logic first_valid;
  logic first_last;
  word_count_t first_words;
  logic second_valid;
  logic second_last;
  word_count_t second_words;
  logic hold_next;
  logic [31:0] hold_word_next;
  logic hold_errored_next;

  always_comb begin
    first_valid = 1'b0;
    first_last = 1'b0;
    first_words = '0;
    second_valid = 1'b0;
    second_last = 1'b0;
    second_words = '0;
    hold_next = 1'b0;
    hold_word_next = (seq_count > word_count_t'(LANES)) ? seq_word[LANES] : seq_word[0];
    hold_errored_next = (seq_count > word_count_t'(LANES)) ? seq_errored[LANES] : seq_errored[0];
    if (seq_count >= word_count_t'(LANES)) begin
      first_valid = 1'b1;
      first_words = word_count_t'(LANES);
      if (seq_count > word_count_t'(LANES)) begin
        if (ending || (LANES == 1)) begin
          second_valid = 1'b1;
          second_last  = ending;
          second_words = seq_count - word_count_t'(LANES);
        end else begin
          hold_next = 1'b1;
        end
      end else begin
        first_last = ending;
      end
    end else if (seq_count != '0) begin
      if (ending) begin
        first_valid = 1'b1;
        first_last  = 1'b1;
        first_words = seq_count;
      end else begin
        hold_next = 1'b1;
      end
    end else if (cut || (rec_deliver && (rec_field.pli == '0))) begin
      first_valid = 1'b1;
      first_last  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_next && !(d_valid && d_last);
    end
  end

  always_ff @(posedge clk) begin
    hold_word_q    <= hold_word_next;
    hold_errored_q <= hold_errored_next;
    errored_q      <= (rec_valid ? 1'b0 : errored_q) || (|seq_errored);
  end

  // the two beats

  function automatic logic [BYTES-1:0] keep_mask(byte_count_t count);
    logic [BYTES-1:0] mask;
    for (int unsigned i = 0; i < BYTES; i++) begin
      mask[BYTES-1-i] = byte_count_t'(i) < count;
    end
    return mask;
  endfunction

  function automatic byte_count_t beat_bytes(word_count_t words, byte_count_t tail_count);
    word_count_t full_words;
    full_words = words - word_count_t'(1);
    return (byte_count_t'(full_words) << 2) + tail_count;
  endfunction

  function automatic logic [W-1:0] byte_mask(logic [BYTES-1:0] keep);
    logic [W-1:0] mask;
    for (int unsigned i = 0; i < BYTES; i++) begin
      mask[8*i+:8] = {8{keep[i]}};
    end
    return mask;
  endfunction

  byte_count_t tail_bytes;
  out_beat_t first_beat;
  out_beat_t second_beat;
  logic first_errored;
  logic second_errored;

  assign tail_bytes = (tail == 2'd0 || cut) ? byte_count_t'(4) : byte_count_t'(tail);

  always_comb begin
    first_beat.data = '0;
    second_beat.data = '0;
    first_errored = !rec_valid && errored_q;
    second_errored = 1'b0;
    for (int unsigned i = 0; i < LANES; i++) begin
      if (word_count_t'(i) < first_words) begin
        first_beat.data[W-1-32*i-:32] = seq_word[i];
        first_errored = first_errored || seq_errored[i];
      end
    end
    second_errored = first_errored;
    for (int unsigned i = 0; i < LANES; i++) begin
      if (word_count_t'(i) < second_words) begin
        second_beat.data[W-1-32*i-:32] = seq_word[LANES+i];
        second_errored = second_errored || seq_errored[LANES+i];
      end
    end

    first_beat.last = first_last;
    first_beat.keep = '1;
    if (first_last) begin
      first_beat.keep = (first_words == '0) ? '0 : keep_mask(beat_bytes(first_words, tail_bytes));
    end
    first_beat.data &= byte_mask(first_beat.keep);
    first_beat.tuser = tuser;
    first_beat.key_type = info.key_type;
    first_beat.tuser.errored = first_errored || (cut && first_last);

    second_beat.last = second_last;
    second_beat.keep = '1;
    if (second_last) begin
      second_beat.keep = keep_mask(beat_bytes(second_words, tail_bytes));
    end
    second_beat.data &= byte_mask(second_beat.keep);
    second_beat.tuser = tuser;
    second_beat.key_type = info.key_type;
    second_beat.tuser.errored = second_errored || (cut && second_last);
  end

  // output queue: at W = 64 a frame that starts on the second lane can end
  // with two beats in one cycle, and the header after it leaves a free cycle

  out_beat_t [FIFO_DEPTH-1:0] fifo_q;
  fifo_ptr_t fifo_write_q;
  fifo_ptr_t fifo_read_q;
  fifo_count_t fifo_count_q;
  logic fifo_pop;
  fifo_count_t fifo_writes;

  assign fifo_pop = fifo_count_q != '0;
  assign fifo_writes = fifo_count_t'(first_valid) + fifo_count_t'(second_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_q <= '0;
      fifo_read_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_write_q <= fifo_write_q + fifo_ptr_t'(fifo_writes);
      fifo_read_q  <= fifo_read_q + fifo_ptr_t'(fifo_pop);
      fifo_count_q <= fifo_count_q + fifo_writes - fifo_count_t'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) begin
      fifo_q[fifo_write_q] <= first_beat;
    end
    if (second_valid) begin
      fifo_q[fifo_write_q+fifo_ptr_t'(1)] <= second_beat;
    end
  end

  // stream and events out

  out_beat_t head;
  hbl_xgtc_pkg::hbl_xgem_rx_event_t events_next;

  assign head = fifo_q[fifo_read_q];

  always_comb begin
    events_next = '0;
    events_next.frame_delivered = fifo_pop && head.last;
    events_next.frame_errored = fifo_pop && head.last && head.tuser.errored;
    events_next.frame_idle = rec_idle;
    events_next.frame_other_port = rec_other;
    events_next.hdr_corrected = rec_corrected;
    events_next.loss_hec = loss_hec;
    events_next.loss_errored = loss_errored;
    events_next.loss_pli = loss_pli;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_tvalid <= 1'b0;
      events   <= '0;
    end else begin
      m_tvalid <= fifo_pop;
      events   <= events_next;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      m_tdata <= head.data;
      m_tkeep <= head.keep;
      m_tlast <= head.last;
      m_tuser <= tuser_t'(head.tuser);
      m_key_type <= head.key_type;
    end
  end

`ifndef SYNTHESIS
  // checks

  logic in_packet_q;
  hbl_xgem_tuser_t last_tuser_q;
  hbl_key_type_e last_key_type_q;
  logic seen_q;
  logic [SFC_BITS-1:0] seen_sfc_q;
  pos_t seen_hdr_q;
  hbl_xgem_tuser_t out_tuser;

  assign out_tuser = hbl_xgem_tuser_t'(m_tuser);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      seen_q <= 1'b0;
    end else if (m_tvalid) begin
      in_packet_q <= !m_tlast;
      last_tuser_q <= out_tuser;
      last_key_type_q <= m_key_type;
      if (!in_packet_q) begin
        seen_q <= 1'b1;
        seen_sfc_q <= out_tuser.sfc;
        seen_hdr_q <= out_tuser.hdr_word;
      end
    end
  end

  ap_tuser_width :
  assert property (@(posedge clk) $bits(tuser_t) == $bits(hbl_xgem_tuser_t))
  else $error("tuser_t is not the width of the XGEM stream's user bits");

  ap_keep_last_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == '1)
  else $error("partial keep before the last beat");

  ap_tuser_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && in_packet_q |->
      {out_tuser.port_id, out_tuser.key_index, out_tuser.options, out_tuser.lf, out_tuser.omci,
       out_tuser.sfc, out_tuser.hdr_word} ==
      {last_tuser_q.port_id, last_tuser_q.key_index, last_tuser_q.options, last_tuser_q.lf,
       last_tuser_q.omci, last_tuser_q.sfc, last_tuser_q.hdr_word} &&
      (out_tuser.errored || !last_tuser_q.errored))
  else $error("user bits change within a packet");

  ap_key_type_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && in_packet_q |-> m_key_type == last_key_type_q)
  else $error("key type changes within a packet");

  ap_hdr_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !in_packet_q && seen_q && out_tuser.sfc == seen_sfc_q |->
      out_tuser.hdr_word > seen_hdr_q)
  else $error("header position not increasing within a frame");

  ap_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid |-> deliver && !lost)
  else $error("beat outside a delivered XGEM frame");

  ap_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count_q + fifo_writes <= fifo_count_t'(FIFO_DEPTH) + fifo_count_t'(fifo_pop))
  else $error("output queue overflow");

  ap_outcome_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> d_valid)
  else $error("header outcome without its beat");

  ap_fast_pli :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_valid && decode_ok |-> decode_field.pli == decode_tag.pli)
  else $error("loop PLI differs from the decoded PLI");

  ap_cut_only_truncated :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> d_truncated)
  else $error("payload ended inside an XGEM frame without truncation");

  ap_padding :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> rec_data_end <= rec_tag.end_pos &&
      int'(rec_tag.end_pos) - int'(rec_data_end) < ALIGN_WORDS)
  else $error("padding after the PLI bytes is not within one alignment unit");

  // judged headers sit on the alignment grid from the payload's first word
  pos_t grid_start_q;
  pos_t grid_start;
  pos_t grid_offset;

  assign grid_start  = (d_valid && d_first) ? d_pos : grid_start_q;
  assign grid_offset = rec_tag.pos - grid_start;

  always_ff @(posedge clk) begin
    grid_start_q <= grid_start;
  end

  ap_header_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> int'(grid_offset) % ALIGN_WORDS == 0)
  else $error("a judged header off the alignment grid");

  ap_hold_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> !hold_valid_q)
  else $error("held word of a previous frame at a new header");
`endif

endmodule
