module fv_xgtc_packet #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_RANGE_MIN,
    localparam hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::build_cfg(BUILD),
    localparam int unsigned W = Cfg.width,
    localparam int unsigned US_W = 2 * W,
    localparam int unsigned US_LANES = US_W / 32
) (
    input logic                                       clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic                                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // allocation queue
    input hbl_xgtc_pkg::hbl_xgtc_alloc_t              alloc_head,
    input logic                                       alloc_head_valid,
    // PHY side: responses and payload stream
    input logic                                       grant_rsp_valid,
    input hbl_pkg::hbl_grant_rsp_t                    grant_rsp,
    input logic                                       m_tready,
    // SDU source
    input logic                                       sdu_req_ready,
    input logic                                       s_sdu_tvalid,
    input logic                          [  US_W-1:0] s_sdu_tdata,
    input logic                          [US_W/8-1:0] s_sdu_tkeep,
    input logic                                       s_sdu_tlast,
    input hbl_xgtc_pkg::hbl_sdu_tuser_t               s_sdu_tuser,
    // register file
    input logic                                       onu_id_valid,
    input logic                                       ploam_wr_push,
    // the first issued list whose first allocation is taken with this high
    // is watched
    input logic                                       watch_pick
);

  import hbl_pkg::*;
  import hbl_xgtc_pkg::*;

  localparam int unsigned DEPTH = Cfg.max_allocs * (Cfg.max_eqd_frames + 2);
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1) + 2;
  localparam int unsigned PLOAMU_WORDS = PLOAM_BYTES / 4;
  // a packet of up to 2^5 allocations of the largest GrantSize
  localparam int unsigned LENGTH_BITS = GRANT_SIZE_BITS + 6;

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [LENGTH_BITS-1:0] length_t;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_LISTED,
    WATCH_SENDING,
    WATCH_DONE
  } watch_e;

  // framer

  logic                                                      alloc_pop;
  logic                                                      m_tvalid;
  logic                                       [US_LANES-1:0] m_tkeep;
  logic                                                      m_tlast;
  logic                                                      sdu_req_valid;
  logic                                                      s_sdu_tready;
  // the stream contents and events are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       [    US_W-1:0] m_tdata;
  hbl_sdu_req_t                                              sdu_req;
  logic                                       [         3:0] ploam_count;
  hbl_xgtc_us_framer_pkg::hbl_xgtc_us_event_t                us_events;
  /* verilator lint_on UNUSEDSIGNAL */

  hbl_xgtc_us_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk             (clk),
      .rst_n           (rst_n),
      .onu_id          (ONU_ID_BITS'(1)),
      .onu_id_valid    (onu_id_valid),
      .ind             ('0),
      .dying_gasp      (1'b0),
      .alloc_head      (alloc_head),
      .alloc_head_valid(alloc_head_valid),
      .alloc_pop       (alloc_pop),
      .grant_rsp_valid (grant_rsp_valid),
      .grant_rsp       (grant_rsp),
      .m_tvalid        (m_tvalid),
      .m_tready        (m_tready),
      .m_tdata         (m_tdata),
      .m_tkeep         (m_tkeep),
      .m_tlast         (m_tlast),
      .sdu_req_valid   (sdu_req_valid),
      .sdu_req_ready   (sdu_req_ready),
      .sdu_req         (sdu_req),
      .s_sdu_tvalid    (s_sdu_tvalid),
      .s_sdu_tready    (s_sdu_tready),
      .s_sdu_tdata     (s_sdu_tdata),
      .s_sdu_tkeep     (s_sdu_tkeep),
      .s_sdu_tlast     (s_sdu_tlast),
      .s_sdu_tuser     (s_sdu_tuser),
      .ploam_wr_message('0),
      .ploam_wr_push   (ploam_wr_push),
      .ploam_default   ('0),
      .ploam_count     (ploam_count),
      .events          (us_events)
  );

  // events at this edge, at the ports of the framer and the encapsulator

  logic rsp_outcome;
  logic verdict;
  logic issued;
  logic list_popped;
  logic used;
  logic list_opened;
  logic beat;
  logic packet_end;
  length_t beat_words;

  always_comb begin
    rsp_outcome = grant_rsp_valid && grant_rsp.status inside {HBL_GRANT_SENT, HBL_GRANT_UNDERRUN,
        HBL_GRANT_ABANDONED};
    verdict = grant_rsp_valid && !rsp_outcome;
    issued = verdict && grant_rsp.status == HBL_GRANT_ISSUED;
    list_popped = alloc_pop && alloc_head.last;
    used = u_framer.u_xgem_tx.alloc_valid && u_framer.u_xgem_tx.alloc_ready;
    beat = m_tvalid && m_tready;
    packet_end = beat && m_tlast;
    beat_words = '0;
    for (int j = 0; j < US_LANES; j++) begin
      beat_words += length_t'(m_tkeep[j]);
    end
  end

  // counts between the ports

  count_t judged_q;
  count_t unsent_q;
  count_t packets_q;
  logic   list_first_q;

  assign list_opened = used && list_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_q <= '0;
      unsent_q <= '0;
      packets_q <= '0;
      list_first_q <= 1'b1;
    end else begin
      judged_q  <= judged_q + count_t'(verdict) - count_t'(list_popped);
      unsent_q  <= unsent_q + count_t'(issued) - count_t'(rsp_outcome);
      packets_q <= packets_q + count_t'(list_opened) - count_t'(packet_end);
      if (alloc_pop) begin
        list_first_q <= alloc_head.last;
      end
    end
  end

  // the watched packet: 1 + 12 (PLOAMu) + the GrantSize of each allocation
  // + 1, counted as its list is taken

  watch_e  watch_q;
  count_t  packets_ahead_q;
  length_t expected_q;
  length_t words_q;
  logic    listing_q;
  logic    watch_start;
  logic    watch_beat;
  length_t words;

  assign watch_start = list_opened && watch_pick && watch_q == WATCH_IDLE;
  assign watch_beat = beat && watch_q inside {WATCH_LISTED, WATCH_SENDING} && packets_ahead_q == '0;
  assign words = words_q + beat_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= WATCH_IDLE;
      packets_ahead_q <= '0;
      expected_q <= '0;
      words_q <= '0;
      listing_q <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_q <= WATCH_LISTED;
        packets_ahead_q <= packets_q - count_t'(packet_end);
        expected_q <= length_t'(alloc_head.grant_size) + length_t'(2) +
            (alloc_head.ploamu ? length_t'(PLOAMU_WORDS) : '0);
        listing_q <= !alloc_head.last;
      end else begin
        if (packet_end && packets_ahead_q != '0) begin
          packets_ahead_q <= packets_ahead_q - 1'b1;
        end
        if (listing_q && used) begin
          expected_q <= expected_q + length_t'(alloc_head.grant_size);
          listing_q  <= !alloc_head.last;
        end
      end
      if (watch_beat) begin
        words_q <= words;
        watch_q <= m_tlast ? WATCH_DONE : WATCH_SENDING;
      end
    end
  end

  // SDU source: answers in request order, each opening with its occupancy beat

  logic   req_taken;
  logic   answer_taken;
  count_t answers_owed_q;
  logic   in_answer_q;

  assign req_taken = sdu_req_valid && sdu_req_ready;
  assign answer_taken = s_sdu_tvalid && s_sdu_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answers_owed_q <= '0;
      in_answer_q <= 1'b0;
    end else begin
      answers_owed_q <= answers_owed_q + count_t'(req_taken) - count_t'(answer_taken && s_sdu_tlast);
      if (answer_taken) begin
        in_answer_q <= !s_sdu_tlast;
      end
    end
  end

`ifdef FORMAL

  // environment

  // formal runs start from this value, and the first edge is in reset
  /* verilator lint_off PROCASSINIT */
  logic first = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic head_wait_q;
  hbl_xgtc_alloc_t head_q;
  logic source_wait_q;
  logic [US_W-1:0] source_data_q;
  logic [US_W/8-1:0] source_keep_q;
  logic source_last_q;
  hbl_sdu_tuser_t source_user_q;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    head_wait_q <= rst_n && alloc_head_valid && !alloc_pop;
    head_q <= alloc_head;
    source_wait_q <= rst_n && s_sdu_tvalid && !s_sdu_tready;
    source_data_q <= s_sdu_tdata;
    source_keep_q <= s_sdu_tkeep;
    source_last_q <= s_sdu_tlast;
    source_user_q <= s_sdu_tuser;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
    // the queue: the head changes only after a pop, and each verdict's list
    // is queued, so at most the queue's depth of verdicts wait for lists
    if (head_wait_q) begin
      assume (alloc_head_valid && alloc_head == head_q);
    end
    assume (!verdict || judged_q < count_t'(DEPTH));
    // the PHY: outcomes only for issued grants
    assume (!grant_rsp_valid || grant_rsp.status inside {HBL_GRANT_ISSUED, HBL_GRANT_SENT,
        HBL_GRANT_UNDERRUN, HBL_GRANT_ABANDONED, HBL_GRANT_LATE, HBL_GRANT_OVERLAP,
        HBL_GRANT_BAD_FRAME, HBL_GRANT_BAD_PROFILE, HBL_GRANT_FLUSHED});
    assume (!rsp_outcome || unsent_q != '0);
    // the register file pushes a PLOAM message only when there is room
    assume (!ploam_wr_push || 32'(ploam_count) < Cfg.ploam_tx_depth);
    // the source
    assume (!s_sdu_tvalid || answers_owed_q != '0);
    assume (!s_sdu_tvalid || s_sdu_tuser.occupancy == !in_answer_q);
    if (source_wait_q) begin
      assume (s_sdu_tvalid && s_sdu_tdata == source_data_q && s_sdu_tkeep == source_keep_q
              && s_sdu_tlast == source_last_q && s_sdu_tuser == source_user_q);
    end
  end

  // properties

  always_comb begin
    if (rst_n && !first) begin
      p_packet_length : assert (!(watch_beat && m_tlast) || (!listing_q && words == expected_q));
      p_packet_not_long : assert (!watch_beat || listing_q || words <= expected_q);
      p_packet_keep : assert (!(m_tvalid && !m_tlast) || m_tkeep == '1);
      p_packet_listed : assert (!m_tvalid || packets_q != '0 || list_opened);
    end
  end

`else

  // the same properties for the simulator

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_beat && m_tlast |-> !listing_q && words == expected_q);

  a_packet_not_long :
  assert property (@(posedge clk) disable iff (!rst_n) watch_beat && !listing_q |-> words <= expected_q);

  a_packet_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == '1);

  a_packet_listed :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> packets_q != '0 || list_opened);

`endif

endmodule
