package hbl_pkg;

  // constants and helpers serve every build, so each build leaves some unused
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // build configuration

  typedef enum logic {
    HBL_XGPON  = 1'b0,
    HBL_XGSPON = 1'b1
  } hbl_pon_mode_e;

  typedef struct packed {
    hbl_pon_mode_e mode;
    int unsigned   width;
    int unsigned   max_grants;
    int unsigned   max_eqd_frames;
    int unsigned   profiles;
    int unsigned   max_psync_dist;
    int unsigned   alloc_ids;
    int unsigned   xgem_ports;
    int unsigned   max_allocs;
    int unsigned   ploam_rx_depth;
    int unsigned   ploam_tx_depth;
  } hbl_cfg_t;

  localparam hbl_cfg_t HBL_CFG_XGPON_W32 = '{
      mode: HBL_XGPON,
      width: 32,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4,
      alloc_ids: 16,
      xgem_ports: 64,
      max_allocs: 64,
      ploam_rx_depth: 8,
      ploam_tx_depth: 4
  };

  localparam hbl_cfg_t HBL_CFG_XGPON_W64 = '{
      mode: HBL_XGPON,
      width: 64,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4,
      alloc_ids: 16,
      xgem_ports: 64,
      max_allocs: 64,
      ploam_rx_depth: 8,
      ploam_tx_depth: 4
  };

  localparam hbl_cfg_t HBL_CFG_XGSPON_W32 = '{
      mode: HBL_XGSPON,
      width: 32,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4,
      alloc_ids: 16,
      xgem_ports: 64,
      max_allocs: 64,
      ploam_rx_depth: 8,
      ploam_tx_depth: 4
  };

  localparam hbl_cfg_t HBL_CFG_XGSPON_W64 = '{
      mode: HBL_XGSPON,
      width: 64,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4,
      alloc_ids: 16,
      xgem_ports: 64,
      max_allocs: 64,
      ploam_rx_depth: 8,
      ploam_tx_depth: 4
  };

  // parameter-range configurations, linted and elaborated beside the shipped builds

  localparam hbl_cfg_t HBL_CFG_RANGE_MIN = '{
      mode: HBL_XGPON,
      width: 32,
      max_grants: 4,
      max_eqd_frames: 0,
      profiles: 2,
      max_psync_dist: 0,
      alloc_ids: 2,
      xgem_ports: 4,
      max_allocs: 4,
      ploam_rx_depth: 2,
      ploam_tx_depth: 1
  };

  localparam hbl_cfg_t HBL_CFG_RANGE_MAX = '{
      mode: HBL_XGSPON,
      width: 64,
      max_grants: 64,
      max_eqd_frames: 4,
      profiles: 8,
      max_psync_dist: 4,
      alloc_ids: 32,
      xgem_ports: 128,
      max_allocs: 128,
      ploam_rx_depth: 16,
      ploam_tx_depth: 8
  };

  // build index, as taken by the build wrappers

  localparam int unsigned HBL_BUILD_XGPON_W32 = 0;
  localparam int unsigned HBL_BUILD_XGPON_W64 = 1;
  localparam int unsigned HBL_BUILD_XGSPON_W32 = 2;
  localparam int unsigned HBL_BUILD_XGSPON_W64 = 3;
  localparam int unsigned HBL_BUILD_RANGE_MIN = 4;
  localparam int unsigned HBL_BUILD_RANGE_MAX = 5;
  localparam int unsigned HBL_BUILDS = 6;

  function automatic hbl_cfg_t build_cfg(int unsigned build);
    case (build)
      HBL_BUILD_XGPON_W32:  return HBL_CFG_XGPON_W32;
      HBL_BUILD_XGPON_W64:  return HBL_CFG_XGPON_W64;
      HBL_BUILD_XGSPON_W32: return HBL_CFG_XGSPON_W32;
      HBL_BUILD_RANGE_MIN:  return HBL_CFG_RANGE_MIN;
      HBL_BUILD_RANGE_MAX:  return HBL_CFG_RANGE_MAX;
      default:              return HBL_CFG_XGSPON_W64;
    endcase
  endfunction

  // downstream frame constants

  localparam int unsigned FRAME_BYTES = 155_520;
  localparam int unsigned PSBD_BYTES = 24;
  localparam int unsigned CW_PER_FRAME = 627;
  localparam int unsigned DS_RS_N = 248;
  localparam int unsigned DS_RS_K = 216;
  localparam int unsigned DS_RS_PARITY = DS_RS_N - DS_RS_K;
  localparam int unsigned DS_RS_T = DS_RS_PARITY / 2;
  localparam int unsigned US_RS_N = 248;
  localparam int unsigned US_RS_K = 232;
  localparam int unsigned US_RS_PARITY = US_RS_N - US_RS_K;
  localparam int unsigned XGTC_FRAME_BYTES = CW_PER_FRAME * DS_RS_K;

  localparam int unsigned SFC_BITS = 51;
  localparam int unsigned PONID_BITS = 51;
  localparam int unsigned HEC_BITS = 13;
  localparam logic [63:0] PSYNC = 64'hC5E5_1840_FD59_BB49;
  localparam logic [63:0] PSBD_MASK = 64'h0F0F_0F0F_0F0F_0F0F;

  localparam int unsigned SCRAMBLER_BITS = 58;
  localparam int unsigned SCRAMBLER_TAP = 39;

  localparam int unsigned CW_INDEX_BITS = 10;
  localparam int unsigned FRAME_TAG_BITS = 2;
  localparam int unsigned CORRECTED_BITS = 5;
  localparam int unsigned MAX_OFFSET_BITS = 6;
  localparam int unsigned ARRIVAL_OFFSET_BITS = MAX_OFFSET_BITS + 1;
  localparam int unsigned SYNC_CANDIDATES = 4;

  // derived constants

  function automatic int unsigned words_per_frame(hbl_cfg_t cfg);
    return FRAME_BYTES * 8 / cfg.width;
  endfunction

  function automatic int unsigned psbd_words(hbl_cfg_t cfg);
    return PSBD_BYTES * 8 / cfg.width;
  endfunction

  function automatic int unsigned cw_words(hbl_cfg_t cfg);
    return DS_RS_N * 8 / cfg.width;
  endfunction

  function automatic int unsigned cw_data_words(hbl_cfg_t cfg);
    return DS_RS_K * 8 / cfg.width;
  endfunction

  function automatic int unsigned cw_parity_words(hbl_cfg_t cfg);
    return DS_RS_PARITY * 8 / cfg.width;
  endfunction

  function automatic int unsigned beats_per_frame(hbl_cfg_t cfg);
    return CW_PER_FRAME * cw_data_words(cfg);
  endfunction

  function automatic int unsigned symbols_per_word(hbl_cfg_t cfg);
    return cfg.width / 8;
  endfunction

  function automatic int unsigned decode_latency_max(hbl_cfg_t cfg);
    return 3 * cw_words(cfg);
  endfunction

  function automatic int unsigned offset_bits(hbl_cfg_t cfg);
    return $clog2(cfg.width);
  endfunction

  function automatic int unsigned grant_queue_depth(hbl_cfg_t cfg);
    return cfg.max_grants * (cfg.max_eqd_frames + 1);
  endfunction

  // downstream word sideband, carried beside a W-bit data word

  typedef struct packed {
    logic                      valid;
    logic                      sof;
    logic                      psbd;
    logic                      cw_start;
    logic                      cw_end;
    logic                      parity;
    logic                      first_cw;
    logic                      last_cw;
    logic                      discard;
    logic [FRAME_TAG_BITS-1:0] frame_tag;
  } hbl_ds_side_t;

  // loss of sync or signal, sent around the decoder to delivery

  typedef struct packed {
    logic                      valid;
    logic [FRAME_TAG_BITS-1:0] frame_tag;
    logic [CW_INDEX_BITS-1:0]  complete_cws;
  } hbl_ds_loss_t;

  // per-frame PSBd result

  typedef struct packed {
    logic                      valid;
    logic [FRAME_TAG_BITS-1:0] frame_tag;
    logic [SFC_BITS-1:0]       sfc;
    logic                      sfc_ok;
    logic [PONID_BITS-1:0]     ponid;
    logic                      ponid_ok;
  } hbl_frame_info_t;

  // codeword status: on every decoder output word, and once per codeword

  typedef struct packed {
    logic [CORRECTED_BITS-1:0] corrected;
    logic                      uncorrectable;
  } hbl_cw_status_t;

  typedef struct packed {
    logic                      valid;
    logic [CORRECTED_BITS-1:0] symbols;
    logic [7:0]                bits;
    logic                      uncorrectable;
  } hbl_cw_stat_t;

  // delivery TUSER

  typedef struct packed {
    logic [SFC_BITS-1:0]       sfc;
    logic [CW_INDEX_BITS-1:0]  cw_index;
    logic [CORRECTED_BITS-1:0] corrected;
    logic                      uncorrectable;
    logic                      truncated;
    logic                      sof;
  } hbl_ds_tuser_t;

  // upstream grant request and response

  typedef enum logic [3:0] {
    HBL_GRANT_ISSUED      = 4'd0,
    HBL_GRANT_SENT        = 4'd1,
    HBL_GRANT_UNDERRUN    = 4'd2,
    HBL_GRANT_ABANDONED   = 4'd3,
    HBL_GRANT_LATE        = 4'd4,
    HBL_GRANT_OVERLAP     = 4'd5,
    HBL_GRANT_BAD_FRAME   = 4'd6,
    HBL_GRANT_BAD_PROFILE = 4'd7,
    HBL_GRANT_FLUSHED     = 4'd8
  } hbl_grant_status_e;

  typedef struct packed {
    logic                      start_ref;
    logic [7:0]                tag;
    logic [7:0]                sfc_low;
    logic [15:0]               start;
    logic [15:0]               length;
    logic [2:0]                profile;
    logic                      fec_on;
    logic [SCRAMBLER_BITS-1:0] seed;
  } hbl_grant_req_t;

  typedef struct packed {
    logic [7:0]        tag;
    hbl_grant_status_e status;
    logic              length_mismatch;
  } hbl_grant_rsp_t;

  // upstream units and time base

  localparam int unsigned LINE_BITS_PER_FRAME = FRAME_BYTES * 8;
  localparam int unsigned US_TIME_BITS = 26;
  localparam int unsigned US_WORD_BITS = 32;
  localparam int unsigned US_CW_DATA_WORDS = US_RS_K / 4;
  localparam int unsigned US_CW_PARITY_WORDS = US_RS_PARITY / 4;
  localparam int unsigned GRANT_TAG_BITS = 8;
  localparam int unsigned SFC_LOW_BITS = 8;
  localparam int unsigned GRANT_WORD_BITS = 16;
  localparam int unsigned PROFILE_BITS = 3;
  localparam int unsigned MAX_PROFILES = 8;
  localparam int unsigned PATTERN_BITS = 64;
  localparam int unsigned REPEAT_BITS = 8;
  localparam int unsigned EQD_BITS = 23;
  localparam int unsigned RESPONSE_BITS = 20;
  localparam int unsigned LASER_BITS = 12;
  localparam int unsigned ISSUE_LEAD_BITS = 20;
  localparam int unsigned ISSUE_LEAD_MIN = 4096;
  localparam int unsigned CHECK_LATENCY = 8;
  localparam int unsigned BUILDER_BURSTS = 8;
  localparam int unsigned MIN_SPACING_WORDS = 8;

  // upstream bit in line bits
  function automatic int unsigned us_bit_ratio(hbl_cfg_t cfg);
    return (cfg.mode == HBL_XGPON) ? 4 : 1;
  endfunction

  function automatic int unsigned us_frame_words(hbl_cfg_t cfg);
    return LINE_BITS_PER_FRAME / US_WORD_BITS / us_bit_ratio(cfg);
  endfunction

  // largest random delay of a serial-number response, 48 us
  function automatic int unsigned max_random_delay_words(hbl_cfg_t cfg);
    return (cfg.mode == HBL_XGPON) ? 3733 : 14930;
  endfunction

  function automatic int unsigned max_eq_delay(hbl_cfg_t cfg);
    return cfg.max_eqd_frames * LINE_BITS_PER_FRAME;
  endfunction

  // edges from the transmit word holding a burst word to the latest payload beat
  function automatic int unsigned payload_margin(hbl_cfg_t cfg);
    return (cfg.mode == HBL_XGPON) ? 64 : 16;
  endfunction

  // A frame's PSync accepted in sync, PSYNC_MARK_LATENCY edges after the
  // edge e that sampled the receive word holding its first bit. That bit is
  // line bit eW + arrival_offset in the deserializer's numbering before any
  // slip, so the offset is the slip count modulo W plus the bit offset in the
  // slipped word, up to 2W - 2.

  typedef struct packed {
    logic                           valid;
    logic [FRAME_TAG_BITS-1:0]      frame_tag;
    logic [ARRIVAL_OFFSET_BITS-1:0] arrival_offset;
  } hbl_psync_mark_t;

  typedef struct packed {
    logic [PATTERN_BITS-1:0] preamble;
    logic [REPEAT_BITS-1:0]  repeats;
    logic [PATTERN_BITS-1:0] delimiter;
  } hbl_us_profile_t;

  typedef struct packed {
    logic                       enable;
    logic [EQD_BITS-1:0]        eq_delay;
    logic [RESPONSE_BITS-1:0]   response;
    logic [LASER_BITS-1:0]      lead;
    logic [LASER_BITS-1:0]      lag;
    logic [ISSUE_LEAD_BITS-1:0] issue_lead;
    logic [3:0]                 profile_count;
  } hbl_us_ctrl_t;

  // an issued grant, handed from the scheduler to the burst builder
  typedef struct packed {
    logic [GRANT_TAG_BITS-1:0]  tag;
    logic [US_TIME_BITS-1:0]    start;
    logic [GRANT_WORD_BITS-1:0] length;
    logic [PROFILE_BITS-1:0]    profile;
    logic                       bank;
    logic                       fec_on;
    logic [SCRAMBLER_BITS-1:0]  seed;
    logic [LASER_BITS-1:0]      lead;
    logic [LASER_BITS-1:0]      lag;
  } hbl_us_burst_t;

  // final outcome of an issued burst, in issue order
  typedef struct packed {
    hbl_grant_status_e status;
    logic              length_mismatch;
  } hbl_us_outcome_t;

  typedef struct packed {
    logic [15:0] queued;
    logic        active_bank;
    logic        bank_pending;
  } hbl_us_status_t;

  typedef struct packed {
    logic rejected;
    logic underrun;
    logic length_mismatch;
  } hbl_us_event_t;

  typedef struct packed {
    logic [31:0] sent;
    logic [31:0] underrun;
    logic [31:0] abandoned;
    logic [31:0] late;
    logic [31:0] overlap;
    logic [31:0] bad_frame;
    logic [31:0] bad_profile;
    logic [31:0] flushed;
    logic [31:0] length_mismatch;
  } hbl_us_counters_t;

  // time of day

  localparam int unsigned TOD_SEC_BITS = 48;
  localparam int unsigned TOD_NS_BITS = 30;
  localparam int unsigned TOD_FRAC_BITS = 44;
  localparam int unsigned TOD_INCR_BITS = 48;
  localparam int unsigned NS_PER_SECOND = 1_000_000_000;

  // a phase step carries or borrows one second at most
  localparam int unsigned TOD_STEP_LIMIT = 999_999_000;

  function automatic logic [TOD_INCR_BITS-1:0] tod_incr_nominal(hbl_cfg_t cfg);
    return (cfg.width == 32) ? 48'h3370_B96A_673E : 48'h66E1_72D4_CE7C;
  endfunction

  typedef struct packed {
    logic [TOD_SEC_BITS-1:0]  sec;
    logic [TOD_NS_BITS-1:0]   ns;
    logic [TOD_FRAC_BITS-1:0] frac;
  } hbl_tod_time_t;

  // staged values and one-cycle commands from the register file
  typedef struct packed {
    logic [TOD_INCR_BITS-1:0] incr;
    logic [TOD_SEC_BITS-1:0]  set_sec;
    logic [TOD_NS_BITS-1:0]   set_ns;
    logic [31:0]              step;
    logic [SFC_BITS-1:0]      capture_sfc;
    logic                     cmd_set;
    logic                     cmd_step;
    logic                     cmd_rate;
    logic                     cmd_arm;
    logic                     cmd_disarm;
  } hbl_tod_ctrl_t;

  typedef struct packed {
    logic          armed;
    logic          done;
    logic          missed;
    hbl_tod_time_t captured;
  } hbl_tod_status_t;

  // line-domain controls

  typedef enum logic [1:0] {
    HBL_SYNC_HUNT    = 2'd0,
    HBL_SYNC_PRESYNC = 2'd1,
    HBL_SYNC_SYNC    = 2'd2
  } hbl_sync_state_e;

  typedef struct packed {
    logic        compat;
    logic [2:0]  psync_dist;
    logic [2:0]  confirm_count;
    logic [3:0]  loss_count;
    logic [15:0] los_run;
  } hbl_sync_ctrl_t;

  typedef struct packed {
    hbl_sync_state_e            state;
    logic                       los;
    logic [MAX_OFFSET_BITS-1:0] bit_offset;
  } hbl_sync_status_t;

  typedef struct packed {
    logic sync_gained;
    logic frame_lost;
    logic signal_lost;
    logic psync_missed;
  } hbl_sync_event_t;

  typedef struct packed {
    logic [SFC_BITS-1:0]   last_sfc;
    logic [PONID_BITS-1:0] ponid;
    logic                  ponid_known;
  } hbl_psbd_status_t;

  typedef struct packed {
    logic sfc_hec_fail;
    logic sfc_jump;
    logic ponid_hec_fail;
    logic ponid_change;
  } hbl_psbd_event_t;

  typedef struct packed {
    logic frame_delivered;
    logic frame_discarded;
    logic frame_truncated;
    logic uncorrectable;
  } hbl_delivery_event_t;

  typedef struct packed {
    logic [15:0] ber_interval;
    logic [31:0] sf_set;
    logic [31:0] sf_clear;
    logic [31:0] sd_set;
    logic [31:0] sd_clear;
  } hbl_stats_ctrl_t;

  typedef struct packed {
    logic [31:0] corrected_symbols;
    logic [31:0] corrected_bits;
    logic [31:0] uncorrectable_cws;
    logic [31:0] frames_delivered;
    logic [31:0] frames_discarded;
    logic [31:0] frames_truncated;
    logic [31:0] psync_missed;
    logic [31:0] sfc_hec_fails;
    logic [31:0] ponid_hec_fails;
    logic [31:0] sfc_jumps;
    logic [31:0] ber_last;
  } hbl_stats_counters_t;

  typedef struct packed {
    logic sf;
    logic sd;
  } hbl_stats_status_t;

  typedef struct packed {
    logic interval_done;
    logic sf_set;
    logic sf_clear;
    logic sd_set;
    logic sd_clear;
  } hbl_stats_event_t;

  // A PSync whose first bit is in the receive word sampled at edge e gives a
  // mark from the flop loaded at edge e + psync_mark_latency(), which a flop
  // fed by the mark first sees at the edge after. The count covers the
  // aligner's line history up to the oldest word of the compare window, its
  // chunk and match registers, one register per pick, and the synchronizer's
  // decision and output registers.
  function automatic int unsigned psync_mark_latency(hbl_cfg_t cfg);
    int unsigned window_words;
    window_words = (2 * cfg.width + PATTERN_BITS - 2) / cfg.width;
    return window_words + 2 + SYNC_CANDIDATES + 2;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
