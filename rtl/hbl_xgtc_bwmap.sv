module hbl_xgtc_bwmap #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type grant_req_t = hbl_pkg::hbl_grant_req_t,
    localparam int unsigned FEC_PROFILES = 2 ** hbl_xgtc_pkg::BURST_PROFILE_BITS,
    localparam int unsigned QUEUE_DEPTH = Cfg.max_allocs * (Cfg.max_eqd_frames + 2),
    localparam int unsigned QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                                             clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  hbl_xgtc_pkg::hbl_xgtc_frame_t                                    frame,
    input  hbl_xgtc_pkg::hbl_xgtc_unit_t                                     unit,
    input  hbl_xgtc_pkg::hbl_alloc_entry_t [              Cfg.alloc_ids-1:0] alloc_table,
    input  logic                           [               FEC_PROFILES-1:0] profile_fec,
    input  logic                                                             pair_bank,
    input  logic                           [hbl_xgtc_pkg::SN_DELAY_BITS-1:0] pair_delay,
    output logic                                                             pair_take,
    output logic                                                             pair_hold,
    output logic                                                             grant_valid,
    input  logic                                                             grant_ready,
    output grant_req_t                                                       grant,
    output hbl_xgtc_pkg::hbl_xgtc_alloc_t                                    alloc_head,
    output logic                                                             alloc_head_valid,
    input  logic                                                             alloc_pop,
    output logic                           [           QUEUE_COUNT_BITS-1:0] alloc_count,
    output hbl_xgtc_pkg::hbl_bwmap_event_t                                   events
);

  import hbl_pkg::*;
  import hbl_xgtc_pkg::*;

  localparam int unsigned CODE_BITS = 64;
  localparam int unsigned CHECK_BITS = HEC_BITS - 1;
  localparam int unsigned INDEX_BITS = (Cfg.alloc_ids > 1) ? $clog2(Cfg.alloc_ids) : 1;
  localparam int unsigned SUM_BITS = GRANT_SIZE_BITS + 1;

  // a queue row is an allocation without its list's pair bit, which is kept
  // once per list
  typedef struct packed {
    logic [TCONT_BITS-1:0]      tcont;
    logic                       dbru;
    logic                       ploamu;
    logic [GRANT_SIZE_BITS-1:0] grant_size;
    logic                       last;
  } row_t;

  // x^12 + x^10 + x^8 + x^5 + x^4 + x^3 + 1
  localparam logic [CHECK_BITS:0] BCH_GENERATOR = 13'h1539;

  typedef logic [CHECK_BITS-1:0] check_t;
  typedef check_t [CODE_BITS-2:0] remainder_table_t;

  // the 51 bits in front of the HEC
  typedef struct packed {
    logic [ALLOC_ID_BITS-1:0]      alloc_id;
    logic                          dbru;
    logic                          ploamu;
    logic [START_TIME_BITS-1:0]    start_time;
    logic [GRANT_SIZE_BITS-1:0]    grant_size;
    logic                          fwi;
    logic [BURST_PROFILE_BITS-1:0] burst_profile;
  } alloc_field_t;

  typedef struct packed {
    logic frame;
    logic map_end;
    logic errored;
    logic clean;
  } decode_tag_t;

  // x^j mod g(x), for the codeword test of the received structure
  // run at elaboration only
  /* verilator coverage_off */
  function automatic remainder_table_t remainder_table();
    remainder_table_t table_value;
    logic [CHECK_BITS:0] value;
    value = (CHECK_BITS + 1)'(1);
    for (int unsigned j = 0; j < CODE_BITS - 1; j++) begin
      table_value[j] = value[CHECK_BITS-1:0];
      value = {value[CHECK_BITS-1:0], 1'b0};
      if (value[CHECK_BITS]) begin
        value ^= BCH_GENERATOR;
      end
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam remainder_table_t REMAINDER = remainder_table();

  // structures of the bandwidth map

  logic structure_in;
  logic [BWMAP_LEN_BITS-1:0] map_left_q;
  logic [SFC_BITS-1:0] frame_sfc_q;
  check_t code_remainder;
  decode_tag_t launch_tag;

  assign structure_in = unit.valid && (unit.kind == HBL_UNIT_ALLOC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_left_q <= '0;
    end else if (frame.valid) begin
      map_left_q <= frame.bwmap_len;
    end else if (structure_in && (map_left_q != '0)) begin
      map_left_q <= map_left_q - BWMAP_LEN_BITS'(1);
    end
  end

  // held from the frame record to its marker leaving the decoder, which is far
  // from the next frame record
  always_ff @(posedge clk) begin
    if (frame.valid) begin
      frame_sfc_q <= frame.sfc;
    end
  end

  always_comb begin
    code_remainder = '0;
    for (int unsigned j = 0; j < CODE_BITS - 1; j++) begin
      if (unit.data[j+1]) begin
        code_remainder ^= REMAINDER[j];
      end
    end
  end

  // The frame record travels through the decoder as a marker, so it stays in
  // order with the structures before and after it.
  assign launch_tag = '{
          frame: frame.valid,
          map_end: structure_in && (map_left_q == BWMAP_LEN_BITS'(1)),
          errored: unit.errored,
          clean: (code_remainder == '0) && !(^unit.data)
      };

  // HEC decode

  logic decode_valid;
  decode_tag_t decode_tag;
  alloc_field_t decode_field;
  logic decode_ok;

  hbl_hec_decoder #(
      .TAG_BITS($bits(decode_tag_t))
  ) u_hec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame.valid || structure_in),
      .in_tag   (launch_tag),
      .in_code  (unit.data),
      .out_valid(decode_valid),
      .out_tag  (decode_tag),
      .out_field(decode_field),
      .out_ok   (decode_ok)
  );

  // table match, every entry in parallel

  logic match_valid_q;
  logic match_frame_q;
  logic match_end_q;
  logic match_accept_q;
  logic match_corrected_q;
  logic match_chain_q;
  alloc_field_t match_field_q;
  logic [Cfg.alloc_ids-1:0] match_hits_q;
  logic [Cfg.alloc_ids-1:0] match_random_q;
  logic decode_accept;

  // a structure with a byte from an uncorrectable codeword is not trusted
  // even when its HEC decodes
  assign decode_accept = decode_ok && !decode_tag.errored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
      match_frame_q <= 1'b0;
    end else begin
      match_valid_q <= decode_valid;
      match_frame_q <= decode_valid && decode_tag.frame;
    end
  end

  always_ff @(posedge clk) begin
    match_end_q <= decode_tag.map_end;
    match_accept_q <= decode_accept;
    match_corrected_q <= decode_accept && !decode_tag.clean;
    match_chain_q <= (decode_field.start_time == START_TIME_CHAIN);
    match_field_q <= decode_field;
    for (int unsigned a = 0; a < Cfg.alloc_ids; a++) begin
      match_hits_q[a] <= alloc_table[a].valid && (alloc_table[a].alloc_id == decode_field.alloc_id);
      match_random_q[a] <= alloc_table[a].random_delay;
    end
  end

  // lowest matching index

  logic [INDEX_BITS-1:0] first_hit;
  logic first_random;

  always_comb begin
    first_hit = '0;
    first_random = 1'b0;
    for (int a = int'(Cfg.alloc_ids) - 1; a >= 0; a--) begin
      if (match_hits_q[a]) begin
        first_hit = INDEX_BITS'(a);
        first_random = match_random_q[a];
      end
    end
  end

  logic item_valid_q;
  logic item_frame_q;
  logic item_end_q;
  logic item_accept_q;
  logic item_corrected_q;
  logic item_matched_q;
  logic item_chain_q;
  logic item_random_q;
  logic [INDEX_BITS-1:0] item_index_q;
  alloc_field_t item_field_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
      item_frame_q <= 1'b0;
    end else begin
      item_valid_q <= match_valid_q && !match_frame_q;
      item_frame_q <= match_frame_q;
    end
  end

  always_ff @(posedge clk) begin
    item_end_q <= match_end_q;
    item_accept_q <= match_accept_q;
    item_corrected_q <= match_corrected_q;
    item_matched_q <= match_accept_q && (match_hits_q != '0);
    item_chain_q <= match_chain_q;
    item_random_q <= first_random;
    item_index_q <= first_hit;
    item_field_q <= match_field_q;
  end

  // burst building

  // The allocation of the open burst is held back until the next structure
  // shows whether it is the burst's last. The map's last structure closes its
  // burst in the following cycle, so at most one burst closes in a cycle.
  logic open_q;
  logic end_pending_q;
  logic overflow_q;
  logic [START_TIME_BITS-1:0] burst_start_q;
  logic [BURST_PROFILE_BITS-1:0] burst_profile_q;
  logic burst_ploamu_q;
  logic burst_random_q;
  logic [SFC_BITS-1:0] burst_sfc_q;
  logic [SFC_BITS-1:0] current_sfc_q;
  logic [SUM_BITS-1:0] burst_sum_q;
  row_t held_q;

  logic joins;
  logic opens;
  logic orphan;
  logic close;
  logic write;
  logic queue_full;
  logic final_overflow;
  logic grant_room;
  logic accept_burst;
  logic drop_queue;
  logic drop_grant;
  row_t written;
  row_t held_next;

  assign joins = item_valid_q && item_matched_q && item_chain_q && open_q;
  assign opens = item_valid_q && item_matched_q && !item_chain_q;
  assign orphan = item_valid_q && item_matched_q && item_chain_q && !open_q;
  assign close = open_q && (end_pending_q || item_frame_q || (item_valid_q && !joins));

  assign write = open_q && (joins || close) && !overflow_q && !queue_full;
  assign final_overflow = overflow_q || queue_full;
  assign accept_burst = close && !final_overflow && grant_room;
  assign drop_queue = close && final_overflow;
  assign drop_grant = close && !final_overflow && !grant_room;

  always_comb begin
    written = held_q;
    written.last = !joins;
  end

  always_comb begin
    held_next.tcont = TCONT_BITS'(item_index_q);
    held_next.dbru = item_field_q.dbru;
    held_next.ploamu = item_field_q.ploamu;
    held_next.grant_size = item_field_q.grant_size;
    held_next.last = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      end_pending_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      end_pending_q <= item_valid_q && item_end_q && (joins || opens);
      if (opens) begin
        open_q <= 1'b1;
        overflow_q <= 1'b0;
      end else if (close) begin
        open_q <= 1'b0;
        overflow_q <= 1'b0;
      end else if (joins && !write) begin
        overflow_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_frame_q) begin
      current_sfc_q <= frame_sfc_q;
    end
    if (opens) begin
      burst_start_q <= item_field_q.start_time;
      burst_profile_q <= item_field_q.burst_profile;
      burst_ploamu_q <= item_field_q.ploamu;
      burst_random_q <= item_random_q;
      burst_sfc_q <= current_sfc_q;
      burst_sum_q <= SUM_BITS'(item_field_q.grant_size);
    end else if (joins && !burst_sum_q[SUM_BITS-1]) begin
      // the top bit stays set once the sum passes the largest length
      burst_sum_q <= burst_sum_q + SUM_BITS'(item_field_q.grant_size);
    end
    if (opens || joins) begin
      held_q <= held_next;
    end
  end

  // serial-number pair

  // An accepted burst takes the pair in force in its closing cycle. A commit
  // in the same cycle changes the pair only after this edge.
  logic [SN_DELAY_BITS-1:0] take_delay;
  logic list_pair;

  assign pair_take  = accept_burst && burst_random_q;
  assign pair_hold  = accept_burst && burst_ploamu_q;
  assign take_delay = burst_random_q ? pair_delay : '0;
  assign list_pair  = burst_ploamu_q && pair_bank;

  // allocation queue

  row_t queue_head;
  logic queue_head_valid;
  logic list_popped;

  assign list_popped = alloc_pop && queue_head_valid && queue_head.last;

  hbl_xgtc_bwmap_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(row_t))
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (write),
      .wr_data   (written),
      .commit    (accept_burst),
      .rollback  (drop_queue || drop_grant),
      .full      (queue_full),
      .count     (alloc_count),
      .head      (queue_head),
      .head_valid(queue_head_valid),
      .pop       (alloc_pop)
  );

  // pair bits, one per committed list in list order

  // A list holds one row at least, so this FIFO never holds more entries
  // than the queue. Its head reaches the output no later than the first row
  // of its list does.
  // The depth is rounded up to a power of two so that every read address
  // lies inside the flop array. A read past the end is undefined in the RTL,
  // which left the equivalence check of the netlist without an answer.
  localparam int unsigned PAIR_DEPTH = 2 ** $clog2(QUEUE_DEPTH);
  localparam int unsigned PAIR_COUNT_BITS = $clog2(PAIR_DEPTH + 1);

  logic pair_head;
  logic pair_head_valid;
  logic unused_pairs_full;
  logic [PAIR_COUNT_BITS-1:0] unused_pairs_count;

  hbl_xgtc_bwmap_fifo #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(1)
  ) u_pairs (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (accept_burst),
      .wr_data   (list_pair),
      .commit    (accept_burst),
      .rollback  (1'b0),
      .full      (unused_pairs_full),
      .count     (unused_pairs_count),
      .head      (pair_head),
      .head_valid(pair_head_valid),
      .pop       (list_popped)
  );

  always_comb begin
    alloc_head.tcont = queue_head.tcont;
    alloc_head.dbru = queue_head.dbru;
    alloc_head.ploamu = queue_head.ploamu;
    alloc_head.pair = pair_head;
    alloc_head.grant_size = queue_head.grant_size;
    alloc_head.last = queue_head.last;
  end

  assign alloc_head_valid = queue_head_valid;

  // grant descriptors

  hbl_xgtc_bwmap_grant #(
      .Cfg        (Cfg),
      .grant_req_t(grant_req_t)
  ) u_grant (
      .clk        (clk),
      .rst_n      (rst_n),
      .room       (grant_room),
      .in_valid   (accept_burst),
      .in_start   (burst_start_q),
      .in_sum     (burst_sum_q),
      .in_ploamu  (burst_ploamu_q),
      .in_profile (burst_profile_q),
      .in_delay   (take_delay),
      .in_sfc     (burst_sfc_q),
      .profile_fec(profile_fec),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant      (grant)
  );

  // events

  hbl_bwmap_event_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.alloc_corrected <= item_valid_q && item_corrected_q;
      events_q.alloc_fail <= item_valid_q && !item_accept_q;
      events_q.alloc_matched <= item_valid_q && item_matched_q;
      events_q.chain_orphan <= orphan;
      events_q.fwi <= item_valid_q && item_matched_q && item_field_q.fwi;
      events_q.burst_dropped <= drop_grant;
      events_q.allocs_dropped <= drop_queue;
      events_q.sn_pair_used <= pair_take;
    end
  end

  assign events = events_q;

  logic unused_unit;
  assign unused_unit = ^{unit.first, unit.last, frame.ploam_count, item_field_q.alloc_id};

`ifndef SYNTHESIS
  // inputs

  ap_frame_apart :
  assert property (@(posedge clk) disable iff (!rst_n) frame.valid |=> !frame.valid [* 8])
  else $error("frame records closer than the decode latency");

  ap_frame_not_with_unit :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame.valid && unit.valid))
  else $error("a frame record and a unit in one cycle");

  // bursts

  ap_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> open_q)
  else $error("a burst closed while none is open");

  ap_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_pending_q |-> !item_valid_q)
  else $error("a structure in the cycle that closes the map's last burst");

  ap_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {accept_burst, drop_queue, drop_grant}
  ) && (close == (accept_burst || drop_queue || drop_grant)))
  else $error("a closed burst without exactly one outcome");

  ap_last_closes :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> (written.last == close))
  else $error("last flag not on exactly the final allocation of a burst");

  ap_pair_head :
  assert property (@(posedge clk) disable iff (!rst_n) queue_head_valid |-> pair_head_valid)
  else $error("queue head without the pair bit of its list");

  ap_pairs_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept_burst |-> !unused_pairs_full)
  else $error("pair bit written to a full FIFO");

  ap_pairs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(unused_pairs_count) <= 32'(alloc_count))
  else $error("more pair bits held than allocations in the queue");

  ap_one_match_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({joins, opens, orphan}))
  else $error("a structure both joins and opens a burst");

  // queue and grant order: every accepted burst has one list and one descriptor

  int unsigned lists_committed_q;
  int unsigned lists_popped_q;
  int unsigned grants_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lists_committed_q <= 0;
      lists_popped_q <= 0;
      grants_taken_q <= 0;
    end else begin
      lists_committed_q <= lists_committed_q + 32'(accept_burst);
      lists_popped_q <= lists_popped_q + 32'(list_popped);
      grants_taken_q <= grants_taken_q + 32'(grant_valid && grant_ready);
    end
  end

  ap_list_before_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grants_taken_q < lists_committed_q)
  else $error("a descriptor offered before its allocation list is in the queue");

  ap_lists_popped :
  assert property (@(posedge clk) disable iff (!rst_n) lists_popped_q <= lists_committed_q)
  else $error("more lists popped than committed");

  ap_lists_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lists_popped_q == lists_committed_q) |-> (alloc_count == '0))
  else $error("allocations in the queue outside every committed list");
`endif

endmodule
