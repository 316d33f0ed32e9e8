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
  } hbl_cfg_t;

  localparam hbl_cfg_t HBL_CFG_XGPON_W32 = '{
      mode: HBL_XGPON,
      width: 32,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4
  };

  localparam hbl_cfg_t HBL_CFG_XGPON_W64 = '{
      mode: HBL_XGPON,
      width: 64,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4
  };

  localparam hbl_cfg_t HBL_CFG_XGSPON_W32 = '{
      mode: HBL_XGSPON,
      width: 32,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4
  };

  localparam hbl_cfg_t HBL_CFG_XGSPON_W64 = '{
      mode: HBL_XGSPON,
      width: 64,
      max_grants: 32,
      max_eqd_frames: 4,
      profiles: 4,
      max_psync_dist: 4
  };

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

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
