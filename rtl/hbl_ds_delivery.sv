module hbl_ds_delivery #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width
) (
    input  logic                                 clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         [W-1:0] in_data,
    input  hbl_pkg::hbl_ds_side_t                in_side,
    input  hbl_pkg::hbl_cw_status_t              in_status,
    input  hbl_pkg::hbl_cw_stat_t                in_cw_stat,
    input  hbl_pkg::hbl_frame_info_t             frame_info,
    input  hbl_pkg::hbl_ds_loss_t                loss,
    output logic                                 m_axis_tvalid,
    output logic                         [W-1:0] m_axis_tdata,
    output logic                                 m_axis_tlast,
    output hbl_pkg::hbl_ds_tuser_t               m_axis_tuser,
    output hbl_pkg::hbl_cw_stat_t                cw_stat,
    output hbl_pkg::hbl_delivery_event_t         events
);

  import hbl_pkg::*;

  localparam int unsigned CW_WORDS = cw_words(Cfg);
  localparam int unsigned DATA_WORDS = cw_data_words(Cfg);
  localparam int unsigned WORD_BITS = $clog2(CW_WORDS);
  localparam int unsigned TAGS = 2 ** FRAME_TAG_BITS;
  localparam int unsigned STAT_DEPTH = 2;
  localparam int unsigned STAT_COUNT_BITS = $clog2(STAT_DEPTH + 1);

  typedef logic [CW_INDEX_BITS-1:0] cw_index_t;
  typedef logic [WORD_BITS-1:0] word_index_t;
  typedef logic [STAT_COUNT_BITS-1:0] stat_count_t;

  localparam word_index_t LAST_DATA_WORD = word_index_t'(DATA_WORDS - 1);

  // per-frame tables, indexed by frame tag

  logic      [TAGS-1:0][SFC_BITS-1:0] sfc_q;
  logic      [TAGS-1:0]               cut_q;
  cw_index_t [TAGS-1:0]               complete_q;
  logic                               frame_first;
  logic      [TAGS-1:0]               retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfc_q <= '0;
    end else if (frame_info.valid) begin
      sfc_q[frame_info.frame_tag] <= frame_info.sfc;
    end
  end

  // a loss can come before the info pulse of its own frame, so a cut is not
  // cleared by the info pulse but by a loss or a first word of one of the two
  // frames after it, which relies on tags advancing by one a frame
  assign frame_first = in_side.valid && in_side.first_cw && in_side.cw_start;

  always_comb begin
    retire = '0;
    if (loss.valid) begin
      retire[loss.frame_tag-FRAME_TAG_BITS'(1)] = 1'b1;
      retire[loss.frame_tag-FRAME_TAG_BITS'(2)] = 1'b1;
    end
    if (frame_first) begin
      retire[in_side.frame_tag-FRAME_TAG_BITS'(1)] = 1'b1;
      retire[in_side.frame_tag-FRAME_TAG_BITS'(2)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q      <= '0;
      complete_q <= '0;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if (loss.valid && loss.frame_tag == FRAME_TAG_BITS'(i)) begin
          cut_q[i]      <= 1'b1;
          complete_q[i] <= loss.complete_cws;
        end else if (retire[i]) begin
          cut_q[i] <= 1'b0;
        end
      end
    end
  end

  // word position in the frame

  word_index_t word_q;
  word_index_t word_next;
  cw_index_t   index_q;
  cw_index_t   index_next;
  cw_index_t   number_q;
  cw_index_t   number_next;

  always_comb begin
    word_next   = in_side.cw_start ? '0 : word_q + 1'b1;
    index_next  = index_q;
    number_next = number_q;
    if (in_side.first_cw) begin
      index_next  = '0;
      number_next = cw_index_t'(1);
    end else if (in_side.cw_start) begin
      index_next  = index_q + 1'b1;
      number_next = number_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= '0;
      index_q  <= '0;
      number_q <= '0;
    end else if (in_side.valid) begin
      word_q   <= word_next;
      index_q  <= index_next;
      number_q <= number_next;
    end
  end

  // codeword statistics queue

  // the decoder may report a codeword before the previous one has left, so
  // a report waits here until the last word of its codeword
  hbl_cw_stat_t [STAT_DEPTH-1:0] stat_q;
  hbl_cw_stat_t [STAT_DEPTH-1:0] stat_next;
  stat_count_t                   stat_count_q;
  stat_count_t                   stat_count_next;
  hbl_cw_stat_t                  stat_head;
  logic                          stat_push;
  logic                          stat_pop;
  logic                          stat_bypass;

  assign stat_push   = in_cw_stat.valid;
  assign stat_pop    = in_side.valid && in_side.cw_end;
  assign stat_bypass = stat_count_q == '0;
  assign stat_head   = stat_bypass ? in_cw_stat : stat_q[0];

  always_comb begin
    stat_next       = stat_q;
    stat_count_next = stat_count_q;
    if (stat_pop && !stat_bypass) begin
      for (int i = 0; i < STAT_DEPTH - 1; i++) begin
        stat_next[i] = stat_q[i+1];
      end
      stat_next[STAT_DEPTH-1] = '0;
      stat_count_next         = stat_count_q - 1'b1;
    end
    if (stat_push && !(stat_pop && stat_bypass) && stat_count_next < stat_count_t'(STAT_DEPTH)) begin
      stat_next[stat_count_next] = in_cw_stat;
      stat_count_next            = stat_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q       <= '0;
      stat_count_q <= '0;
    end else begin
      stat_q       <= stat_next;
      stat_count_q <= stat_count_next;
    end
  end

  // stage 1: word with its position

  logic                                word_valid_q;
  logic                                cw_start_q;
  logic                                parity_q;
  logic                                first_cw_q;
  logic                                last_cw_q;
  logic                                discard_q;
  logic           [FRAME_TAG_BITS-1:0] tag_q;
  logic           [             W-1:0] data_q;
  hbl_cw_status_t                      status_q;
  cw_index_t                           word_index_q;
  cw_index_t                           word_number_q;
  logic                                last_data_q;
  hbl_cw_stat_t                        word_stat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q  <= 1'b0;
      cw_start_q    <= 1'b0;
      parity_q      <= 1'b0;
      first_cw_q    <= 1'b0;
      last_cw_q     <= 1'b0;
      discard_q     <= 1'b0;
      tag_q         <= '0;
      status_q      <= '0;
      word_index_q  <= '0;
      word_number_q <= '0;
      last_data_q   <= 1'b0;
      word_stat_q   <= '0;
    end else begin
      word_valid_q  <= in_side.valid;
      cw_start_q    <= in_side.cw_start;
      parity_q      <= in_side.parity;
      first_cw_q    <= in_side.first_cw;
      last_cw_q     <= in_side.last_cw;
      discard_q     <= in_side.discard;
      tag_q         <= in_side.frame_tag;
      status_q      <= in_status;
      word_index_q  <= index_next;
      word_number_q <= number_next;
      last_data_q   <= in_side.valid && !in_side.parity && word_next == LAST_DATA_WORD;
      word_stat_q   <= stat_pop ? stat_head : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_side.valid) begin
      data_q <= in_data;
    end
  end

  // stage 2: delivery decision

  logic cut;
  logic cut_end;
  logic kept;
  logic beat;
  logic beat_last;
  logic beat_first;

  assign cut        = cut_q[tag_q];
  assign cut_end    = cut && word_number_q == complete_q[tag_q];
  assign kept       = word_valid_q && !discard_q && (!cut || word_number_q <= complete_q[tag_q]);
  assign beat       = kept && !parity_q;
  assign beat_last  = beat && last_data_q && (last_cw_q || cut_end);
  assign beat_first = beat && first_cw_q && cw_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= '0;
      cw_stat       <= '0;
      events        <= '0;
    end else begin
      m_axis_tvalid              <= beat;
      m_axis_tlast               <= beat_last;
      m_axis_tuser.sfc           <= beat_first ? sfc_q[tag_q] : '0;
      m_axis_tuser.cw_index      <= word_index_q;
      m_axis_tuser.corrected     <= status_q.corrected;
      m_axis_tuser.uncorrectable <= status_q.uncorrectable;
      m_axis_tuser.truncated     <= beat_last && cut_end;
      m_axis_tuser.sof           <= beat_first;

      cw_stat.valid              <= kept && word_stat_q.valid;
      cw_stat.symbols            <= word_stat_q.symbols;
      cw_stat.bits               <= word_stat_q.bits;
      cw_stat.uncorrectable      <= word_stat_q.uncorrectable;

      events.frame_delivered     <= beat_last;
      events.frame_truncated     <= beat_last && cut_end;
      events.frame_discarded     <= word_valid_q && discard_q && first_cw_q && cw_start_q;
      events.uncorrectable       <= kept && word_stat_q.valid && word_stat_q.uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      m_axis_tdata <= data_q;
    end
  end

  // the PON-ID and the PSBd marks are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{in_side.sof, in_side.psbd, frame_info.ponid, frame_info.ponid_ok};

`ifndef SYNTHESIS
  // output frame bracket
  logic                           frame_open_q;
  cw_index_t                      last_index_q;
  logic      [FRAME_TAG_BITS-1:0] open_tag_q;
  logic      [FRAME_TAG_BITS-1:0] beat_tag_q;
  logic      [          TAGS-1:0] info_seen_q;
  logic      [          TAGS-1:0] sfc_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_tag_q <= '0;
    end else begin
      beat_tag_q <= tag_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      last_index_q <= '0;
      open_tag_q   <= '0;
    end else if (m_axis_tvalid) begin
      frame_open_q <= !m_axis_tlast;
      last_index_q <= m_axis_tuser.cw_index;
      if (m_axis_tuser.sof) begin
        open_tag_q <= beat_tag_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_seen_q <= '0;
      sfc_ok_q    <= '0;
    end else if (frame_info.valid) begin
      info_seen_q[frame_info.frame_tag] <= 1'b1;
      sfc_ok_q[frame_info.frame_tag]    <= frame_info.sfc_ok;
    end
  end

  // input contract

  ap_side_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_side.valid |-> !(in_side.cw_start || in_side.cw_end || in_side.parity))
  else $error("codeword flags on an invalid word");

  ap_no_psbd_word :
  assert property (@(posedge clk) disable iff (!rst_n) in_side.valid |-> !in_side.psbd)
  else $error("PSBd word marked valid at the decoder output");

  ap_cw_end_is_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_side.valid && in_side.cw_end |-> in_side.parity)
  else $error("codeword ends on a data word");

  ap_status_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_side.valid && !in_side.cw_start && word_valid_q |-> in_status == status_q)
  else $error("codeword status changes inside a codeword");

  ap_frame_marks_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_side.valid && !frame_first && word_valid_q |->
      in_side.discard == discard_q && in_side.frame_tag == tag_q)
  else $error("discard mark or frame tag changes inside a frame");

  ap_frame_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_side.valid |-> info_seen_q[in_side.frame_tag])
  else $error("codeword of a frame with no frame info");

  ap_discard_matches_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_side.valid && info_seen_q[in_side.frame_tag] |->
      in_side.discard == !sfc_ok_q[in_side.frame_tag])
  else $error("discard mark disagrees with the frame's SFC check");

  ap_stat_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_push && !stat_pop |-> stat_count_q < stat_count_t'(STAT_DEPTH))
  else $error("codeword statistics queue overflow");

  ap_stat_for_complete_cw :
  assert property (@(posedge clk) disable iff (!rst_n) stat_pop |-> stat_head.valid)
  else $error("complete codeword without statistics");

  ap_loss_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss.valid && frame_open_q && loss.frame_tag == open_tag_q |->
      loss.complete_cws > last_index_q)
  else $error("loss names a codeword that has already been delivered");

  // output stream

  ap_beat_is_data_word :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> $past(
      word_valid_q && !parity_q && !discard_q
  ))
  else $error("beat from a parity word or a discarded frame");

  ap_sof_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser.sof |-> !frame_open_q)
  else $error("start of frame before the previous frame's TLAST");

  ap_beat_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> frame_open_q || m_axis_tuser.sof)
  else $error("beat outside a frame");

  ap_sof_first_cw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser.sof |-> m_axis_tuser.cw_index == '0)
  else $error("start of frame not on codeword 0");

  ap_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tuser.sof |->
      m_axis_tuser.cw_index == last_index_q || m_axis_tuser.cw_index == last_index_q + 1'b1)
  else $error("codeword index does not step by one within a frame");

  ap_sfc_on_sof_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axis_tvalid && m_axis_tuser.sof) |-> m_axis_tuser.sfc == '0)
  else $error("SFC outside the first beat");

  ap_truncated_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tuser.truncated |-> m_axis_tvalid && m_axis_tlast)
  else $error("truncated mark outside TLAST");

  ap_tlast_is_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tlast |-> m_axis_tvalid)
  else $error("TLAST without TVALID");

  ap_uncorrectable_not_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser.uncorrectable |-> m_axis_tuser.corrected == '0)
  else $error("uncorrectable beat with a correction count");

  ap_delivered_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.frame_delivered == (m_axis_tvalid && m_axis_tlast))
  else $error("frame delivered event apart from TLAST");

  ap_truncated_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.frame_truncated == m_axis_tuser.truncated)
  else $error("frame truncated event apart from the truncated TLAST");

  ap_uncorrectable_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      events.uncorrectable |-> cw_stat.valid && cw_stat.uncorrectable)
  else $error("uncorrectable event without its codeword");
`endif

endmodule
