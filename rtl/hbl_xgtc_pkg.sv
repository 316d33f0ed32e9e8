package hbl_xgtc_pkg;

  // constants and records serve every build and both directions
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // downstream XGTC frame

  localparam int unsigned XGTC_WORDS = hbl_pkg::XGTC_FRAME_BYTES / 4;
  localparam int unsigned XGTC_WORD_BITS = 16;
  localparam int unsigned HLEND_BYTES = 4;
  localparam int unsigned ALLOC_BYTES = 8;
  localparam int unsigned PLOAM_BYTES = 48;
  localparam int unsigned UNIT_BYTES = ALLOC_BYTES;
  localparam int unsigned PLOAM_UNITS = PLOAM_BYTES / UNIT_BYTES;
  localparam int unsigned XGEM_HDR_BYTES = 8;

  localparam int unsigned BWMAP_LEN_BITS = 11;
  localparam int unsigned PLOAM_COUNT_BITS = 8;
  localparam int unsigned ALLOC_ID_BITS = 14;
  localparam int unsigned START_TIME_BITS = 16;
  localparam int unsigned GRANT_SIZE_BITS = 16;
  localparam int unsigned BURST_PROFILE_BITS = 2;
  localparam int unsigned PLI_BITS = 14;
  localparam int unsigned KEY_INDEX_BITS = 2;
  localparam int unsigned PORT_ID_BITS = 16;
  localparam int unsigned OPTIONS_BITS = 18;
  localparam int unsigned ONU_ID_BITS = 10;
  localparam int unsigned IND_BITS = 9;
  localparam int unsigned BUFOCC_BITS = 24;
  localparam int unsigned BIP_BITS = 32;

  localparam logic [ONU_ID_BITS-1:0] ONU_ID_BROADCAST = 10'h3FF;
  localparam logic [START_TIME_BITS-1:0] START_TIME_CHAIN = 16'hFFFF;
  localparam logic [PORT_ID_BITS-1:0] PORT_ID_IDLE = 16'hFFFF;

  localparam int unsigned SN_DELAY_BITS = 16;
  localparam logic [7:0] XGEM_PAD_BYTE = 8'h55;

  // rules that differ by PON mode

  // upstream words in one unit of StartTime and GrantSize
  function automatic int unsigned map_unit_words(hbl_pkg::hbl_cfg_t cfg);
    return (cfg.mode == hbl_pkg::HBL_XGPON) ? 1 : 4;
  endfunction

  // XGEM payloads are padded to this many bytes
  function automatic int unsigned xgem_align_bytes(hbl_pkg::hbl_cfg_t cfg);
    return (cfg.mode == hbl_pkg::HBL_XGPON) ? 4 : 8;
  endfunction

  // first word after the payload; XGS-PON ends the frame with a 4-byte trailer
  function automatic int unsigned payload_end_word(hbl_pkg::hbl_cfg_t cfg);
    return (cfg.mode == hbl_pkg::HBL_XGPON) ? XGTC_WORDS : XGTC_WORDS - 1;
  endfunction

  // XGEM decryption

  localparam int unsigned AES_BLOCK_BITS = 128;
  localparam int unsigned AES_KEY_BITS = 128;
  localparam int unsigned AES_BLOCK_BYTES = AES_BLOCK_BITS / 8;
  localparam int unsigned AES_LATENCY = 11;
  localparam int unsigned XGEM_DECRYPT_LATENCY = AES_LATENCY + 1;
  localparam int unsigned CTR_SFC_BITS = 50;
  localparam int unsigned IFC_BITS = 14;
  localparam int unsigned KEY_SLOTS = 4;
  localparam int unsigned KEY_SLOT_BITS = $clog2(KEY_SLOTS);

  // key index of an XGEM header
  localparam logic [KEY_INDEX_BITS-1:0] KEY_INDEX_CLEAR = 2'd0;
  localparam logic [KEY_INDEX_BITS-1:0] KEY_INDEX_FIRST = 2'd1;
  localparam logic [KEY_INDEX_BITS-1:0] KEY_INDEX_SECOND = 2'd2;
  localparam logic [KEY_INDEX_BITS-1:0] KEY_INDEX_RESERVED = 2'd3;

  typedef enum logic [1:0] {
    HBL_KEY_NONE      = 2'd0,
    HBL_KEY_UNICAST   = 2'd1,
    HBL_KEY_BROADCAST = 2'd2,
    HBL_KEY_RESERVED  = 2'd3
  } hbl_key_type_e;

  typedef struct packed {
    logic                    valid;
    logic [AES_KEY_BITS-1:0] key;
  } hbl_key_slot_t;

  // slots 0 and 1 hold the unicast keys 1 and 2, slots 2 and 3 the broadcast ones
  function automatic logic [KEY_SLOT_BITS-1:0] key_slot(hbl_key_type_e key_type,
                                                        logic [KEY_INDEX_BITS-1:0] key_index);
    return {key_type == HBL_KEY_BROADCAST, key_index == KEY_INDEX_SECOND};
  endfunction

  // SFC bits 49 to 0 and the 16-byte block of the header, twice
  function automatic logic [AES_BLOCK_BITS-1:0] initial_counter(
      logic [hbl_pkg::SFC_BITS-1:0] sfc, logic [XGTC_WORD_BITS-1:0] hdr_word);
    logic [AES_BLOCK_BITS/2-1:0] half;
    half = {sfc[CTR_SFC_BITS-1:0], hdr_word[XGTC_WORD_BITS-1-:IFC_BITS]};
    return {half, half};
  endfunction

  // table sizes at their largest over the configurations
  localparam int unsigned TCONT_BITS = 5;
  localparam int unsigned PORT_INDEX_BITS = 7;

  // fields as sent, most significant first

  typedef struct packed {
    logic [BWMAP_LEN_BITS-1:0]   bwmap_len;
    logic [PLOAM_COUNT_BITS-1:0] ploam_count;
    logic [hbl_pkg::HEC_BITS-1:0] hec;
  } hbl_hlend_t;

  typedef struct packed {
    logic [ALLOC_ID_BITS-1:0]      alloc_id;
    logic                          dbru;
    logic                          ploamu;
    logic [START_TIME_BITS-1:0]    start_time;
    logic [GRANT_SIZE_BITS-1:0]    grant_size;
    logic                          fwi;
    logic [BURST_PROFILE_BITS-1:0] burst_profile;
    logic [hbl_pkg::HEC_BITS-1:0]  hec;
  } hbl_alloc_struct_t;

  typedef struct packed {
    logic [PLI_BITS-1:0]          pli;
    logic [KEY_INDEX_BITS-1:0]    key_index;
    logic [PORT_ID_BITS-1:0]      port_id;
    logic [OPTIONS_BITS-1:0]      options;
    logic                         lf;
    logic [hbl_pkg::HEC_BITS-1:0] hec;
  } hbl_xgem_hdr_t;

  typedef struct packed {
    logic [ONU_ID_BITS-1:0]       onu_id;
    logic [IND_BITS-1:0]          ind;
    logic [hbl_pkg::HEC_BITS-1:0] hec;
  } hbl_us_hdr_t;

  // frame parser outputs

  typedef struct packed {
    logic                         valid;
    logic [hbl_pkg::SFC_BITS-1:0] sfc;
    logic [BWMAP_LEN_BITS-1:0]    bwmap_len;
    logic [PLOAM_COUNT_BITS-1:0]  ploam_count;
  } hbl_xgtc_frame_t;

  typedef enum logic {
    HBL_UNIT_ALLOC = 1'b0,
    HBL_UNIT_PLOAM = 1'b1
  } hbl_unit_kind_e;

  // one 8-byte unit of the header after HLend: an allocation structure or
  // a sixth of a PLOAM message
  typedef struct packed {
    logic                    valid;
    hbl_unit_kind_e          kind;
    logic                    first;
    logic                    last;
    logic                    errored;
    logic [UNIT_BYTES*8-1:0] data;
  } hbl_xgtc_unit_t;

  // sideband of a payload beat; data, 4-byte lane keep and lane errored
  // marks travel beside it at W bits
  typedef struct packed {
    logic                      valid;
    logic                      first;
    logic                      last;
    logic                      truncated;
    logic [XGTC_WORD_BITS-1:0] start_word;
  } hbl_xgtc_pay_side_t;

  // XGEM stream TUSER

  typedef struct packed {
    logic [PORT_ID_BITS-1:0]      port_id;
    logic [KEY_INDEX_BITS-1:0]    key_index;
    logic [OPTIONS_BITS-1:0]      options;
    logic                         lf;
    logic                         omci;
    logic                         errored;
    logic [hbl_pkg::SFC_BITS-1:0] sfc;
    logic [XGTC_WORD_BITS-1:0]    hdr_word;
  } hbl_xgem_tuser_t;

  // lookup tables, written over APB

  typedef struct packed {
    logic                     valid;
    logic [ALLOC_ID_BITS-1:0] alloc_id;
    logic                     random_delay;
  } hbl_alloc_entry_t;

  typedef struct packed {
    logic                    valid;
    logic [PORT_ID_BITS-1:0] port_id;
    logic                    omci;
    hbl_key_type_e           key_type;
  } hbl_port_entry_t;

  // a received PLOAM message at the head of the receive FIFO
  typedef struct packed {
    logic                         errored;
    logic [hbl_pkg::SFC_BITS-1:0] sfc;
    logic [PLOAM_BYTES*8-1:0]     message;
  } hbl_ploam_msg_t;

  // one-cycle events, counted in the register file

  typedef struct packed {
    logic frame_ok;
    logic hlend_corrected;
    logic hlend_fail;
  } hbl_parse_event_t;

  typedef struct packed {
    logic alloc_corrected;
    logic alloc_fail;
    logic alloc_matched;
    logic chain_orphan;
    logic fwi;
    logic burst_dropped;
    logic allocs_dropped;
    logic sn_pair_used;
  } hbl_bwmap_event_t;

  typedef struct packed {
    logic received;
    logic errored;
    logic dropped_full;
  } hbl_ploam_rx_event_t;

  typedef struct packed {
    logic frame_delivered;
    logic frame_errored;
    logic frame_idle;
    logic frame_other_port;
    logic hdr_corrected;
    logic loss_hec;
    logic loss_errored;
    logic loss_pli;
  } hbl_xgem_rx_event_t;

  typedef struct packed {
    logic [KEY_SLOTS-1:0] frame_decrypted;
    logic                 drop_key_reserved;
    logic                 drop_key_invalid;
    logic                 drop_key_type;
  } hbl_xgem_decrypt_event_t;

  // upstream: an accepted grant's allocations, in BWmap order

  typedef struct packed {
    logic [TCONT_BITS-1:0]      tcont;
    logic                       dbru;
    logic                       ploamu;
    logic                       pair;
    logic [GRANT_SIZE_BITS-1:0] grant_size;
    logic                       last;
  } hbl_xgtc_alloc_t;

  // SDU source request, occupancy answer and fragment descriptor

  localparam int unsigned BUDGET_BITS = GRANT_SIZE_BITS + 2;

  // SDU bytes that the framer put into one allocation, the sum of its PLIs
  typedef struct packed {
    logic [TCONT_BITS-1:0]  tcont;
    logic [BUDGET_BITS-1:0] bytes;
    logic                   last;
  } hbl_alloc_sdu_t;

  typedef struct packed {
    logic [TCONT_BITS-1:0]  tcont;
    logic [BUDGET_BITS-1:0] budget;
  } hbl_sdu_req_t;

  typedef struct packed {
    logic [BUFOCC_BITS-1:0] occupancy;
  } hbl_sdu_occ_t;

  typedef struct packed {
    logic [PORT_ID_BITS-1:0] port_id;
    logic [PLI_BITS-1:0]     length;
    logic                    sdu_end;
  } hbl_sdu_frag_t;

  // an answer is one occupancy beat, then each fragment from a beat of its own
  typedef struct packed {
    logic          occupancy;
    logic          frag_start;
    hbl_sdu_occ_t  occ;
    hbl_sdu_frag_t frag;
  } hbl_sdu_tuser_t;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
