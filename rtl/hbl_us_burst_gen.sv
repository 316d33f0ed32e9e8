module hbl_us_burst_gen #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned PTR_BITS = 7,
    parameter int unsigned ADDR_BITS = 7,
    parameter int unsigned UNIT_BITS = 17,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned SLOTS = hbl_pkg::BUILDER_BURSTS,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned SHIFT_BITS = $clog2(W)
) (
    input  logic                                                                 clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                                 flush,
    input  logic                                                                 advance,
    input  logic                     [hbl_pkg::US_TIME_BITS-1:0]                 now,
    input  hbl_pkg::hbl_us_burst_t   [                SLOTS-1:0]                 desc,
    input  hbl_pkg::hbl_us_profile_t [                SLOTS-1:0]                 desc_profile,
    input  logic                     [             PTR_BITS-1:0]                 issue_count,
    input  logic                                                                 issue_valid,
    input  logic                     [hbl_pkg::US_TIME_BITS-1:0]                 issue_start,
    output logic                     [             PTR_BITS-1:0]                 started_count,
    output logic                     [             PTR_BITS-1:0]                 close_count,
    output logic                     [             PTR_BITS-1:0]                 release_count,
    output logic                     [             PTR_BITS-1:0]                 query_packet,
    input  logic                     [            UNIT_BITS-1:0]                 query_units,
    input  logic                     [            ADDR_BITS-1:0]                 query_base,
    output logic                                                                 rd_en,
    output logic                     [             PTR_BITS-1:0]                 rd_packet,
    output logic                     [            ADDR_BITS-1:0]                 rd_addr,
    input  logic                     [                  2*W-1:0]                 rd_data,
    output logic                                                                 done_valid,
    output logic                     [             PTR_BITS-1:0]                 done_index,
    output logic                                                                 done_underrun,
    output logic                     [                      1:0]                 lane_valid,
    output logic                     [                      1:0]                 lane_start,
    output logic                     [                      1:0][SHIFT_BITS-1:0] lane_shift,
    output logic                     [                      1:0][ SLOT_BITS-1:0] lane_slot,
    output logic                     [                      1:0][         W-1:0] lane_word
);

  import hbl_pkg::*;

  localparam int unsigned UNITS = W / US_WORD_BITS;
  localparam int unsigned LANES = 2 * UNITS;
  localparam int unsigned UNIT_SHIFT = $clog2(UNITS);
  localparam int unsigned BEAT_SHIFT = $clog2(LANES);
  localparam int unsigned R = us_bit_ratio(Cfg);
  localparam int unsigned STEP = W / R;
  localparam int unsigned FETCH_AHEAD = (payload_margin(Cfg) - 1) * STEP;
  // slots between the fetch decision and the buffer read, so that the burst
  // word reaches tx_data exactly payload_margin() edges after its deadline
  localparam int unsigned DELAY = (R == 1) ? 11 : 12;
  localparam int unsigned PATTERN_WORDS = PATTERN_BITS / W;
  localparam int unsigned PATTERN_COUNT_BITS = REPEAT_BITS + 3;
  localparam int unsigned CW_BITS = $clog2(US_CW_DATA_WORDS + 1);
  localparam int unsigned PARITY_BITS = $clog2(US_CW_PARITY_WORDS + 1);
  localparam int unsigned PARITY_INDEX_BITS = $clog2(US_CW_PARITY_WORDS);

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [US_TIME_BITS-1:0] time_t;
  typedef logic [GRANT_WORD_BITS-1:0] count_t;
  typedef logic [PATTERN_COUNT_BITS-1:0] pattern_count_t;
  typedef logic [CW_BITS-1:0] cw_count_t;
  typedef logic [PARITY_BITS-1:0] parity_count_t;

  typedef enum logic [1:0] {
    UNIT_ZERO   = 2'd0,
    UNIT_DATA   = 2'd1,
    UNIT_PARITY = 2'd2
  } unit_kind_e;

  typedef struct packed {
    logic                                    main_valid;
    ptr_t                                    main_ptr;
    slot_t                                   main_slot;
    logic                                    pattern;
    logic                                    delimiter;
    logic                                    low_half;
    unit_kind_e [UNITS-1:0]                  kind;
    logic [UNITS-1:0][PARITY_INDEX_BITS-1:0] parity_index;
    logic [UNITS-1:0]                        present;
    logic                                    read;
    logic [ADDR_BITS-1:0]                    addr;
    logic                                    upper;
    logic                                    encode;
    logic                                    encode_first;
    logic                                    encode_last;
    logic                                    encode_half;
    logic                                    first_payload;
    logic                                    release_packet;
    logic                                    head_valid;
    slot_t                                   head_slot;
    logic [SHIFT_BITS-1:0]                   head_shift;
    logic                                    head_delimiter;
  } record_t;

  // slots and records are selected by the low bits of a burst count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(ptr_t index);
    return slot_t'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_older(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = a - b;
    return diff[PTR_BITS-1];
  endfunction

  function automatic cw_count_t cw_size(count_t left);
    return (left > count_t'(US_CW_DATA_WORDS)) ? cw_count_t'(US_CW_DATA_WORDS) : cw_count_t'(left);
  endfunction

  // time of the transmit word decided in this cycle, one cycle ahead

  time_t fetch_time_q;
  time_t fetch_time_next;

  assign fetch_time_next = now + time_t'(FETCH_AHEAD + STEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_time_q <= '0;
    end else begin
      fetch_time_q <= fetch_time_next;
    end
  end

  // burst starts

  ptr_t                             started_q;
  time_t                            head_start;
  count_t                           head_length;
  logic                             head_fec;
  logic           [REPEAT_BITS-1:0] head_repeats;
  pattern_count_t                   head_pattern_words;
  time_t                            head_offset;
  logic                             head_pending;
  logic           [      SLOTS-1:0] slot_due_q;
  logic                             head_due;
  logic                             head_go;
  logic                             main_free;

  assign head_start = desc[slot_of(started_q)].start;
  assign head_length = desc[slot_of(started_q)].length;
  assign head_fec = desc[slot_of(started_q)].fec_on;
  assign head_repeats = desc_profile[slot_of(started_q)].repeats;
  assign head_offset = head_start - fetch_time_q;
  assign head_pattern_words = pattern_count_t'(PATTERN_WORDS) *
      (pattern_count_t'(head_repeats) + 1'b1);
  assign head_pending = started_q != issue_count;

  // Every slot is compared with the fetch time one edge ahead, from the start
  // that it will hold, so that only a select lies between the head and its
  // due flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_due_q <= '1;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (issue_valid && slot_of(issue_count) == slot_t'(s)) begin
          slot_due_q[s] <= $signed(issue_start - fetch_time_next) < $signed(time_t'(W));
        end else begin
          slot_due_q[s] <= $signed(desc[s].start - fetch_time_next) < $signed(time_t'(W));
        end
      end
    end
  end

  assign head_due = head_pending && slot_due_q[slot_of(started_q)];
  assign head_go  = advance && head_due && main_free;

  // main generator state

  logic                                                    main_active_q;
  ptr_t                                                    main_ptr_q;
  logic                                                    fec_q;
  logic           [REPEAT_BITS-1:0]                        repeats_q;
  pattern_count_t                                          pattern_index_q;
  pattern_count_t                                          pattern_left_q;
  count_t                                                  data_left_q;
  cw_count_t                                               cw_left_q;
  parity_count_t                                           parity_left_q;
  logic                                                    cw_first_q;
  count_t                                                  unit_q;
  logic                                                    underrun_q;
  logic                                                    closed_q;
  logic                                                    first_payload_q;

  // one burst word of the main generator

  unit_kind_e     [      UNITS-1:0]                        kind;
  logic           [      UNITS-1:0][PARITY_INDEX_BITS-1:0] parity_index;
  logic           [      UNITS-1:0]                        present;
  count_t                                                  data_left;
  cw_count_t                                               cw_left;
  parity_count_t                                           parity_left;
  logic                                                    cw_first;
  count_t                                                  unit;
  logic                                                    underrun;
  logic                                                    encode_first;
  logic                                                    encode_last;
  logic                                                    encode_half;
  logic                                                    has_data;
  logic                                                    in_pattern;
  logic                                                    pattern_delimiter;
  logic                                                    main_last;
  logic                                                    close_now;

  assign in_pattern = pattern_left_q != '0;

  if (UNITS == 1) begin : g_pattern_w32
    logic [PATTERN_COUNT_BITS-2:0] pattern_number;
    assign pattern_number    = pattern_index_q[PATTERN_COUNT_BITS-1:1];
    assign pattern_delimiter = pattern_number >= (PATTERN_COUNT_BITS - 1)'(repeats_q);
  end else begin : g_pattern_w64
    assign pattern_delimiter = pattern_index_q >= PATTERN_COUNT_BITS'(repeats_q);
  end

  always_comb begin
    kind         = {UNITS{UNIT_ZERO}};
    parity_index = '0;
    present      = '0;
    data_left    = data_left_q;
    cw_left      = cw_left_q;
    parity_left  = parity_left_q;
    cw_first     = cw_first_q;
    unit         = unit_q;
    underrun     = underrun_q;
    encode_first = 1'b0;
    encode_last  = 1'b0;
    encode_half  = 1'b0;
    has_data     = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      if (data_left != '0 && (!fec_q || cw_left != '0)) begin
        kind[u]  = UNIT_DATA;
        has_data = 1'b1;
        if (!underrun && UNIT_BITS'(unit) < query_units) begin
          present[u] = 1'b1;
        end else begin
          underrun = 1'b1;
        end
        if (u == 0) begin
          encode_first = cw_first;
        end
        cw_first  = 1'b0;
        data_left = data_left - 1'b1;
        unit      = unit + 1'b1;
        if (fec_q) begin
          cw_left = cw_left - 1'b1;
          if (cw_left == '0) begin
            encode_last = 1'b1;
            encode_half = int'(u) < int'(UNITS) - 1;
            parity_left = parity_count_t'(US_CW_PARITY_WORDS);
          end
        end
      end else if (fec_q && parity_left != '0) begin
        kind[u]         = UNIT_PARITY;
        parity_index[u] = PARITY_INDEX_BITS'(US_CW_PARITY_WORDS - parity_left);
        parity_left     = parity_left - 1'b1;
        if (parity_left == '0 && data_left != '0) begin
          cw_left  = cw_size(data_left);
          cw_first = 1'b1;
        end
      end
    end
  end

  assign main_last = main_active_q && !in_pattern && data_left == '0 && parity_left == '0;
  assign main_free = !main_active_q || main_last;
  assign close_now = advance && main_active_q && !in_pattern && !closed_q &&
      (underrun || main_last);

  // decision record

  record_t fetch;

  always_comb begin
    fetch            = '0;
    fetch.main_valid = main_active_q;
    fetch.main_ptr   = main_ptr_q;
    fetch.main_slot  = slot_of(main_ptr_q);
    fetch.pattern    = in_pattern;
    fetch.delimiter  = pattern_delimiter;
    fetch.low_half   = UNITS == 1 && pattern_index_q[0];
    if (!in_pattern) begin
      fetch.kind           = kind;
      fetch.parity_index   = parity_index;
      fetch.present        = present;
      fetch.read           = |present;
      fetch.addr           = query_base + ADDR_BITS'(unit_q >> BEAT_SHIFT);
      fetch.upper          = !unit_q[UNIT_SHIFT];
      fetch.encode         = fec_q && has_data;
      fetch.encode_first   = encode_first;
      fetch.encode_last    = encode_last;
      fetch.encode_half    = encode_half;
      fetch.first_payload  = first_payload_q;
      fetch.release_packet = main_last;
    end
    fetch.head_valid     = head_go;
    fetch.head_slot      = slot_of(started_q);
    fetch.head_shift     = head_offset[SHIFT_BITS-1:0];
    fetch.head_delimiter = head_repeats == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q       <= '0;
      main_active_q   <= 1'b0;
      main_ptr_q      <= '0;
      fec_q           <= 1'b0;
      repeats_q       <= '0;
      pattern_index_q <= '0;
      pattern_left_q  <= '0;
      data_left_q     <= '0;
      cw_left_q       <= '0;
      parity_left_q   <= '0;
      cw_first_q      <= 1'b0;
      unit_q          <= '0;
      underrun_q      <= 1'b0;
      closed_q        <= 1'b0;
      first_payload_q <= 1'b0;
    end else if (flush) begin
      started_q     <= issue_count;
      main_active_q <= 1'b0;
    end else if (advance) begin
      if (head_go) begin
        started_q       <= started_q + 1'b1;
        main_active_q   <= 1'b1;
        main_ptr_q      <= started_q;
        fec_q           <= head_fec;
        repeats_q       <= head_repeats;
        pattern_index_q <= pattern_count_t'(1);
        pattern_left_q  <= head_pattern_words - 1'b1;
        data_left_q     <= head_length;
        cw_left_q       <= head_fec ? cw_size(head_length) : '0;
        parity_left_q   <= '0;
        cw_first_q      <= 1'b1;
        unit_q          <= '0;
        underrun_q      <= 1'b0;
        closed_q        <= 1'b0;
        first_payload_q <= 1'b1;
      end else if (main_last) begin
        main_active_q <= 1'b0;
      end else if (main_active_q && in_pattern) begin
        pattern_index_q <= pattern_index_q + 1'b1;
        pattern_left_q  <= pattern_left_q - 1'b1;
      end else if (main_active_q) begin
        data_left_q     <= data_left;
        cw_left_q       <= cw_left;
        parity_left_q   <= parity_left;
        cw_first_q      <= cw_first;
        unit_q          <= unit;
        underrun_q      <= underrun;
        closed_q        <= closed_q || close_now;
        first_payload_q <= 1'b0;
      end
    end
  end

  assign started_count = started_q;
  assign query_packet  = main_ptr_q;

  // packet closing and outcome of the main generator

  ptr_t close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
    end else if (flush) begin
      close_q <= issue_count;
    end else if (close_now) begin
      close_q <= close_q + 1'b1;
    end
  end

  assign close_count = close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid    <= 1'b0;
      done_index    <= '0;
      done_underrun <= 1'b0;
    end else begin
      done_valid    <= advance && main_last && !flush;
      done_index    <= main_ptr_q;
      done_underrun <= underrun;
    end
  end

  // delay to the buffer read

  record_t [DELAY-1:0] delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else if (flush) begin
      delay_q <= '0;
    end else if (advance) begin
      delay_q[0] <= fetch;
      for (int i = 1; i < DELAY; i++) begin
        delay_q[i] <= delay_q[i-1];
      end
    end
  end

  // buffer read

  record_t read_q;
  ptr_t    release_q;

  assign rd_en = advance && delay_q[DELAY-1].main_valid && delay_q[DELAY-1].read;
  assign rd_addr = delay_q[DELAY-1].addr;
  assign rd_packet = delay_q[DELAY-1].main_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (flush) begin
      read_q <= '0;
    end else if (advance) begin
      read_q <= delay_q[DELAY-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else if (flush) begin
      release_q <= issue_count;
    end else if (advance && read_q.main_valid && read_q.release_packet) begin
      release_q <= release_q + 1'b1;
    end
  end

  assign release_count = release_q;

  // payload words and parity encoder

  logic [W-1:0] read_half;
  logic [W-1:0] payload;

  assign read_half = read_q.upper ? rd_data[2*W-1-:W] : rd_data[W-1:0];

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      payload[W-1-US_WORD_BITS*u-:US_WORD_BITS] =
          read_q.present[u] ? read_half[W-1-US_WORD_BITS*u-:US_WORD_BITS] : '0;
    end
  end

  logic                      parity_valid;
  logic [8*US_RS_PARITY-1:0] parity;
  logic                      encode;
  logic                      encode_abort;
  logic                      encode_open_q;

  // a flush ends an open codeword with a last word, as the encoder only
  // restarts after one
  assign encode       = advance && read_q.main_valid && read_q.encode && !flush;
  assign encode_abort = flush && encode_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encode_open_q <= 1'b0;
    end else if (encode_abort) begin
      encode_open_q <= 1'b0;
    end else if (encode) begin
      encode_open_q <= !read_q.encode_last;
    end
  end

  hbl_rs_encoder #(
      .Cfg(Cfg)
  ) u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (encode || encode_abort),
      .in_data   (payload),
      .in_first  (read_q.encode_first && !flush),
      .in_last   (read_q.encode_last || flush),
      .in_half   (read_q.encode_half && !flush),
      .out_valid (parity_valid),
      .out_parity(parity)
  );

  // assembly and scrambling

  record_t         build_q;
  logic    [W-1:0] payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_q <= '0;
    end else if (flush) begin
      build_q <= '0;
    end else if (advance) begin
      build_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      payload_q <= payload;
    end
  end

  logic [W-1:0] keystream;
  logic         scramble_load;
  logic         scramble_step;

  assign scramble_load = advance && read_q.main_valid && !read_q.pattern && read_q.first_payload;
  assign scramble_step = advance && build_q.main_valid && !build_q.pattern;

  hbl_scrambler_lfsr #(
      .WIDTH(W)
  ) u_scrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (scramble_load),
      .seed     (desc[read_q.main_slot].seed),
      .advance  (scramble_step),
      .keystream(keystream)
  );

  logic [PATTERN_BITS-1:0] pattern_value;
  logic [           W-1:0] main_word;
  logic [           W-1:0] head_word;

  assign pattern_value = build_q.delimiter ? desc_profile[build_q.main_slot].delimiter :
      desc_profile[build_q.main_slot].preamble;

  always_comb begin
    main_word = '0;
    if (build_q.pattern) begin
      main_word = build_q.low_half ? W'(pattern_value) : pattern_value[PATTERN_BITS-1-:W];
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        case (build_q.kind[u])
          UNIT_DATA: begin
            main_word[W-1-US_WORD_BITS*u-:US_WORD_BITS] =
                payload_q[W-1-US_WORD_BITS*u-:US_WORD_BITS] ^
                keystream[W-1-US_WORD_BITS*u-:US_WORD_BITS];
          end
          UNIT_PARITY: begin
            main_word[W-1-US_WORD_BITS*u-:US_WORD_BITS] =
                parity[8*US_RS_PARITY-1-US_WORD_BITS*build_q.parity_index[u]-:US_WORD_BITS] ^
                keystream[W-1-US_WORD_BITS*u-:US_WORD_BITS];
          end
          default: begin
            main_word[W-1-US_WORD_BITS*u-:US_WORD_BITS] = '0;
          end
        endcase
      end
    end
  end

  assign head_word = build_q.head_delimiter ?
      desc_profile[build_q.head_slot].delimiter[PATTERN_BITS-1-:W] :
      desc_profile[build_q.head_slot].preamble[PATTERN_BITS-1-:W];

  // per-lane output, lane = burst slot bit 0

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
      lane_start <= '0;
      lane_shift <= '0;
      lane_slot  <= '0;
    end else if (flush) begin
      lane_valid <= '0;
      lane_start <= '0;
    end else if (advance) begin
      for (int l = 0; l < 2; l++) begin
        lane_valid[l] <= (build_q.main_valid && build_q.main_slot[0] == l[0]) ||
            (build_q.head_valid && build_q.head_slot[0] == l[0]);
        lane_start[l] <= build_q.head_valid && build_q.head_slot[0] == l[0];
        if (build_q.head_valid && build_q.head_slot[0] == l[0]) begin
          lane_shift[l] <= build_q.head_shift;
          lane_slot[l]  <= build_q.head_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < 2; l++) begin
        lane_word[l] <= (build_q.head_valid && build_q.head_slot[0] == l[0]) ? head_word :
            main_word;
      end
    end
  end

`ifndef SYNTHESIS
  logic head_due_now;

  assign head_due_now = head_pending && $signed(head_offset) < $signed(time_t'(W));

  ap_head_due :
  assert property (@(posedge clk) disable iff (!rst_n) head_due == head_due_now)
  else $error("due flag of the burst start out of step with its start time");

  ap_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) advance && head_due |-> main_free)
  else $error("burst start while the previous burst is still being built");

  ap_start_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) head_go |-> !head_offset[US_TIME_BITS-1])
  else $error("burst start after its first transmit word");

  ap_bursts_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !is_older(issue_count, started_q))
  else $error("burst started before it was issued");

  ap_codeword_starts_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && main_active_q && !in_pattern && kind[0] != UNIT_DATA |-> !cw_first_q || !fec_q ||
      parity_left_q != '0 || data_left_q == '0)
  else $error("codeword start away from a burst word boundary");

  ap_units_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && main_active_q && !in_pattern && data_left_q != '0 && parity_left_q == '0 |->
      (unit_q & count_t'(UNITS - 1)) == '0)
  else $error("payload word not at a burst word boundary");

  ap_close_order :
  assert property (@(posedge clk) disable iff (!rst_n) close_now |-> close_q == main_ptr_q)
  else $error("packet closed out of order");

  ap_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) !is_older(close_q, release_q))
  else $error("packet released before it was closed");

  ap_parity_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q.main_valid && read_q.encode && read_q.encode_last && advance |=> parity_valid)
  else $error("parity not ready after the last codeword word");

  ap_head_main_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_q.main_valid && build_q.head_valid |-> build_q.main_slot[0] != build_q.head_slot[0])
  else $error("burst start and burst body on the same lane");
`endif

endmodule
