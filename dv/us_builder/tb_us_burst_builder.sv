module tb_us_burst_builder #(
    parameter int BUILD = 3
);

  import hbl_pkg::*;

  // upstream times are 64-bit and mixed freely with 32-bit counts
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam hbl_cfg_t Cfg = build_cfg(BUILD);
  localparam int W = Cfg.width;
  localparam int R = us_bit_ratio(Cfg);
  localparam int STEP = W / R;
  localparam int M = payload_margin(Cfg);
  localparam int LANES = 2 * W / 32;
  localparam int PROFILES = Cfg.profiles;
  localparam int FLUSH_ZERO = 8;
  localparam int RECORDS = 32;
  localparam int CW_WORDS = 58;
  localparam int PARITY_BYTES = 16;
  localparam longint TIME_MASK = (64'd1 << US_TIME_BITS) - 1;
  localparam longint WATCHDOG_EDGES = 64'd4_000_000;

  // dut

  logic                                                 clk;
  /* verilator lint_off SYNCASYNCNET */
  logic                                                 rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic            [US_TIME_BITS-1:0]                   now;
  logic                                                 tx_strobe;
  logic                                                 burst_valid;
  logic                                                 burst_ready;
  hbl_us_burst_t                                        burst;
  logic                                                 flush;
  hbl_us_profile_t [             1:0][MAX_PROFILES-1:0] profiles;
  logic                                                 s_axis_tvalid;
  logic                                                 s_axis_tready;
  logic            [         2*W-1:0]                   s_axis_tdata;
  logic            [       LANES-1:0]                   s_axis_tkeep;
  logic                                                 s_axis_tlast;
  logic            [           W-1:0]                   tx_data;
  logic            [           W-1:0]                   tx_en;
  logic                                                 outcome_valid;
  hbl_us_outcome_t                                      outcome;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hbl_us_burst_builder #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .tx_strobe    (tx_strobe),
      .burst_valid  (burst_valid),
      .burst_ready  (burst_ready),
      .burst        (burst),
      .flush        (flush),
      .profiles     (profiles),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .tx_data      (tx_data),
      .tx_en        (tx_en),
      .outcome_valid(outcome_valid),
      .outcome      (outcome)
  );

  // reference: RS(248,232) parity by LFSR division, and the scrambler

  int gf_generator[PARITY_BYTES+1];

  function automatic int gf_mul(int a, int b);
    int product;
    product = 0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product ^= a;
      end
      a = a << 1;
      if (a[8]) begin
        a ^= 'h11d;
      end
    end
    return product;
  endfunction

  function automatic void make_generator();
    int root;
    for (int i = 0; i <= PARITY_BYTES; i++) begin
      gf_generator[i] = 0;
    end
    gf_generator[0] = 1;
    root = 1;
    for (int i = 0; i < PARITY_BYTES; i++) begin
      for (int j = PARITY_BYTES; j > 0; j--) begin
        gf_generator[j] = gf_generator[j-1] ^ gf_mul(gf_generator[j], root);
      end
      gf_generator[0] = gf_mul(gf_generator[0], root);
      root = gf_mul(root, 2);
    end
  endfunction

  // parity bytes of data bytes, first parity byte first
  function automatic void rs_parity(input byte unsigned data[$], output byte unsigned parity[16]);
    int remainder[PARITY_BYTES];
    int feedback;
    for (int i = 0; i < PARITY_BYTES; i++) begin
      remainder[i] = 0;
    end
    foreach (data[n]) begin
      feedback = int'(data[n]) ^ remainder[PARITY_BYTES-1];
      for (int i = PARITY_BYTES - 1; i > 0; i--) begin
        remainder[i] = remainder[i-1] ^ gf_mul(feedback, gf_generator[i]);
      end
      remainder[0] = gf_mul(feedback, gf_generator[0]);
    end
    for (int i = 0; i < PARITY_BYTES; i++) begin
      parity[i] = byte'(remainder[PARITY_BYTES-1-i]);
    end
  endfunction

  // stimulus records

  class packet_c;
    int unsigned words       [$];
    longint      accepted    [$];
    int          sent;
    int          stall_at;
    longint      stall_edges;
    longint      stall_until;
    bit          empty_last;
    bit          done;
    longint      last_edge;
  endclass

  class burst_c;
    int             index;
    longint         u0;
    longint         u1;
    longint         first;
    longint         last;
    int             length;
    int             repeats;
    int             lead;
    int             lag;
    int             profile;
    int             bank;
    bit             fec;
    longint         seed;
    logic    [63:0] preamble;
    logic    [63:0] delimiter;
    packet_c        packet;
    longint         issue_edge;
    longint         last_taken;
    bit             abandoned;
    longint         flush_edge;
    bit             compliant;
    bit             cut;
    longint         cut_edge;
    bit             finalized;
    bit             underrun;
    bit             mismatch;
    bit             bits       [];
  endclass

  class spec_c;
    int length;
    int profile;
    bit fec;
    int lead;
    int lag;
    longint gap;
    int align;
    bit align_window;
    bit adjacent;
    int issue_extra;
    int packet_words;
    int stall_at;
    longint stall_edges;
    bit flush_burst;
    longint flush_offset;
    bit empty_last;
  endclass

  // state

  burst_c  bursts          [$];
  packet_c packets         [$];
  spec_c   plan            [$];
  int      errors;
  int      checked_words;
  int      checked_bursts;
  int      outcome_count;
  int      finalize_ptr;
  int      check_low;
  int      source_ptr;
  int      held_low;
  int      count_sent;
  int      count_underrun;
  int      count_abandoned;
  int      count_mismatch;
  int      count_cut;
  int      count_cut_lead;
  int      waiting_full;
  int      pair_hits       [2] [];
  bit      duty_low;
  int      duty_percent;
  bit      duty_history    [$];
  spec_c   next_spec;
  burst_c  pending;
  longint  pending_issue;
  longint  previous_u0;
  longint  previous_last;
  bit      have_previous;
  bit      compliant_phase;
  longint  flush_time;
  bit      flush_armed;
  int      bank_in_use;
  bit      beat_taken;
  bit      burst_taken;

  typedef struct {
    longint       t;
    longint       e;
    logic [W-1:0] data;
    logic [W-1:0] en;
  } taken_t;

  taken_t         taken_log   [$];
  bit             last_strobe;
  logic   [W-1:0] last_data;
  logic   [W-1:0] last_en;

  // time base

  longint         origin;
  longint         edge_count;
  int             phase;
  longint         phase_edge;
  bit             phase_known;

  function automatic longint tau(longint e);
    return origin + e * STEP;
  endfunction

  function automatic bit strobe_at(longint e);
    if (R == 1) begin
      return 1'b0;
    end
    return (e % 4) == longint'(phase);
  endfunction

  function automatic bit taken_at(longint e);
    return R == 1 || strobe_at(e);
  endfunction

  // edge whose transmit word holds upstream bit t
  function automatic longint take_edge(longint t);
    longint j;
    if (R == 1) begin
      return (t - origin) / W;
    end
    j = (t - origin - longint'(phase) * STEP) / W;
    return longint'(phase) + 4 * j;
  endfunction

  function automatic longint grid_offset();
    if (R == 1) begin
      return origin % W;
    end
    return (origin + longint'(phase) * STEP) % W;
  endfunction

  // expected burst bits from the specification

  function automatic int codewords(int length);
    return (length + CW_WORDS - 1) / CW_WORDS;
  endfunction

  function automatic longint burst_bits(int repeats, int length, bit fec);
    return 64 * (repeats + 1) + 32 * (length + (fec ? 4 * codewords(length) : 0));
  endfunction

  function automatic void finalize(burst_c b);
    int           late_from;
    int unsigned  data       [ $];
    int unsigned  unit_values[ $];
    bit           keystream  [ $];
    int           n;
    int           position;
    longint       deadline;
    longint       word_start;
    bit           in_time;
    byte unsigned cw_bytes   [ $];
    byte unsigned parity     [16];
    int           start;

    late_from = b.length;
    for (int i = 0; i < b.length; i++) begin
      position = b.fec ? i + 4 * (i / CW_WORDS) : i;
      word_start = b.u0 + ((64 * (b.repeats + 1) + 32 * position) / W) * W;
      deadline = take_edge(word_start) - M;
      in_time    = i < b.packet.words.size() && b.packet.accepted[i] >= 0 &&
          b.packet.accepted[i] <= deadline;
      if (!in_time) begin
        late_from = i;
        break;
      end
    end
    b.underrun = late_from < b.length;
    if (b.underrun && b.compliant && !b.abandoned && !b.cut) begin
      $display("FAIL burst %0d underran at word %0d with a source at the stated duty", b.index,
               late_from);
      errors++;
    end
    b.mismatch = b.packet.words.size() != b.length;

    for (int i = 0; i < b.length; i++) begin
      data.push_back(i < late_from ? b.packet.words[i] : 0);
    end

    // payload unit_values with parity
    start = 0;
    while (start < b.length) begin
      n = b.fec ? ((b.length - start > CW_WORDS) ? CW_WORDS : b.length - start) : b.length;
      cw_bytes.delete();
      for (int i = start; i < start + n; i++) begin
        unit_values.push_back(data[i]);
        for (int k = 3; k >= 0; k--) begin
          cw_bytes.push_back(byte'(data[i] >> (8 * k)));
        end
      end
      if (b.fec) begin
        rs_parity(cw_bytes, parity);
        for (int p = 0; p < 4; p++) begin
          unit_values.push_back({parity[4*p], parity[4*p+1], parity[4*p+2], parity[4*p+3]});
        end
      end
      start += n;
    end

    // keystream: seed bit 57 first, then k(n) = k(n-39) ^ k(n-58)
    for (int i = 0; i < 58; i++) begin
      keystream.push_back(b.seed[57-i]);
    end
    while (keystream.size() < 32 * unit_values.size()) begin
      n = keystream.size();
      keystream.push_back(keystream[n-39] ^ keystream[n-58]);
    end

    b.bits = new[burst_bits(b.repeats, b.length, b.fec)];
    n = 0;
    for (int rep = 0; rep < b.repeats; rep++) begin
      for (int i = 63; i >= 0; i--) begin
        b.bits[n++] = b.preamble[i];
      end
    end
    for (int i = 63; i >= 0; i--) begin
      b.bits[n++] = b.delimiter[i];
    end
    foreach (unit_values[u]) begin
      for (int i = 31; i >= 0; i--) begin
        b.bits[n] = unit_values[u][i] ^ keystream[32*u+31-i];
        n++;
      end
    end
    if (n != b.bits.size()) begin
      $display("FAIL burst %0d: %0d bits built, %0d expected", b.index, n, b.bits.size());
      errors++;
    end
    b.finalized = 1'b1;
  endfunction

  // scheduler model

  function automatic void plan_burst(spec_c s);
    plan.push_back(s);
  endfunction

  function automatic spec_c random_spec(int max_length);
    spec_c s;
    int    pick;
    s = new();
    pick = $urandom_range(99);
    if (pick < 50) begin
      s.length = $urandom_range(1, 40);
    end else if (pick < 90) begin
      s.length = $urandom_range(1, max_length);
    end else begin
      s.length = $urandom_range(1, 4 * max_length);
    end
    s.profile = $urandom_range(PROFILES - 1);
    s.fec = $urandom_range(1);
    s.lead = ($urandom_range(3) == 0) ? 0 : $urandom_range(($urandom_range(3) == 0) ? 4095 : 200);
    s.lag = ($urandom_range(3) == 0) ? 0 : $urandom_range(($urandom_range(3) == 0) ? 4095 : 200);
    s.gap = ($urandom_range(2) == 0) ? 0 : $urandom_range(($urandom_range(3) == 0) ? 20000 : 300);
    s.align = -1;
    s.adjacent = $urandom_range(2) == 0;
    s.issue_extra = ($urandom_range(3) == 0) ? 0 : $urandom_range(3000);
    s.packet_words = s.length;
    s.stall_at = -1;
    s.flush_burst = 1'b0;
    s.empty_last = $urandom_range(3) == 0;
    return s;
  endfunction

  // place and issue the next planned burst, as the scheduler would
  function automatic void schedule(longint e);
    spec_c  s;
    burst_c b;
    longint earliest;
    longint bits;
    int     issue_lead;
    if (pending != null || plan.size() == 0) begin
      return;
    end
    s           = plan[0];
    b           = new();
    b.length    = s.length;
    b.profile   = s.profile;
    b.bank      = bank_in_use;
    b.fec       = s.fec;
    b.lead      = s.lead;
    b.lag       = s.lag;
    b.seed      = {$urandom(), $urandom()} & ((64'd1 << 58) - 1);
    b.preamble  = profiles[b.bank][b.profile].preamble;
    b.delimiter = profiles[b.bank][b.profile].delimiter;
    b.repeats   = int'(profiles[b.bank][b.profile].repeats);
    bits        = burst_bits(b.repeats, b.length, b.fec);
    issue_lead  = ISSUE_LEAD_MIN + s.issue_extra;

    earliest    = tau(e + 2) + b.lead + issue_lead;
    if (have_previous) begin
      if (previous_last + 1 + b.lead > earliest) begin
        earliest = previous_last + 1 + b.lead;
      end
      if (previous_u0 + 8 * W > earliest) begin
        earliest = previous_u0 + 8 * W;
      end
    end
    if (!s.adjacent) begin
      earliest += s.gap;
    end
    b.u0 = earliest;
    if (s.align >= 0) begin
      // place the end of the data, or of the window, at bit s.align of a word
      while (((s.align_window ? b.u0 + bits + b.lag : b.u0 + bits) - grid_offset()) % W !=
             longint'(s.align)) begin
        b.u0++;
      end
    end
    b.u1    = b.u0 + bits - 1;
    b.first = b.u0 - b.lead;
    b.last  = b.u1 + b.lag;
    if (b.u0 - b.lead - issue_lead < tau(e + 1)) begin
      // too close for the scheduler's lead; the plan waits for the next slot
      return;
    end
    void'(plan.pop_front());
    b.index       = bursts.size();
    pending       = b;
    pending_issue = b.u0 - b.lead - issue_lead;
    next_spec     = s;
  endfunction

  function automatic packet_c make_packet(spec_c s);
    packet_c p;
    p = new();
    for (int i = 0; i < s.packet_words; i++) begin
      p.words.push_back($urandom());
      p.accepted.push_back(-1);
    end
    p.sent        = 0;
    p.stall_at    = s.stall_at;
    p.stall_edges = s.stall_edges;
    p.stall_until = -1;
    p.empty_last  = s.empty_last && (s.packet_words % LANES == 0);
    p.done        = 1'b0;
    return p;
  endfunction

  // payload source

  int source_word;

  function automatic bit duty_force();
    int valid_count;
    valid_count = 0;
    foreach (duty_history[i]) begin
      valid_count += duty_history[i];
    end
    return duty_history.size() >= 15 && valid_count < 8;
  endfunction

  function automatic void drive_source(longint e);
    packet_c p;
    int      remaining;
    bit      go;
    if (s_axis_tvalid) begin
      return;
    end
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    if (source_ptr >= packets.size()) begin
      return;
    end
    p = packets[source_ptr];
    if (p.stall_at >= 0 && p.sent >= p.stall_at && p.stall_until < 0) begin
      p.stall_until = e + p.stall_edges;
    end
    if (p.stall_until >= 0 && e < p.stall_until) begin
      return;
    end
    go = duty_low ?
        ($urandom_range(99) < duty_percent) : ($urandom_range(99) < duty_percent || duty_force());
    if (!go) begin
      return;
    end
    remaining = p.words.size() - p.sent;
    for (int l = 0; l < LANES; l++) begin
      if (l < remaining) begin
        s_axis_tdata[2*W-1-32*l-:32] = p.words[p.sent+l];
        s_axis_tkeep[LANES-1-l]      = 1'b1;
      end else begin
        s_axis_tdata[2*W-1-32*l-:32] = $urandom();
      end
    end
    s_axis_tlast  = remaining < LANES || (remaining == LANES && !p.empty_last) || (remaining == 0);
    s_axis_tvalid = 1'b1;
  endfunction

  function automatic void source_accepted(longint e);
    packet_c p;
    int      count;
    p     = packets[source_ptr];
    count = 0;
    for (int l = 0; l < LANES; l++) begin
      if (s_axis_tkeep[LANES-1-l]) begin
        p.accepted[p.sent+l] = e;
        count++;
      end
    end
    p.sent += count;
    if (s_axis_tlast) begin
      p.done      = 1'b1;
      p.last_edge = e;
      source_ptr++;
    end
  endfunction

  // transmit check

  function automatic bit burst_ready_to_check(burst_c b, longint e);
    if (b.finalized) begin
      return 1'b1;
    end
    if (b.abandoned) begin
      return e > b.flush_edge + FLUSH_ZERO;
    end
    return e > b.last_taken + 1;
  endfunction

  function automatic void check_word(taken_t word, ref bit ready);
    logic   [W-1:0] want_data;
    logic   [W-1:0] want_en;
    logic   [W-1:0] may_zero;
    burst_c         b;
    longint         t;
    ready = 1'b1;
    for (int j = check_low; j < bursts.size(); j++) begin
      b = bursts[j];
      if (b.last >= word.t && b.first < word.t + W && !b.finalized) begin
        ready = 1'b0;
        return;
      end
    end
    want_data = '0;
    want_en   = '0;
    may_zero  = '0;
    for (int j = check_low; j < bursts.size(); j++) begin
      b = bursts[j];
      if (b.last < word.t || b.first >= word.t + W) begin
        continue;
      end
      for (int i = 0; i < W; i++) begin
        t = word.t + i;
        if (t >= b.first && t <= b.last) begin
          if (b.abandoned && word.e >= b.flush_edge + FLUSH_ZERO) begin
            continue;
          end
          if (b.cut && word.e >= b.cut_edge) begin
            continue;
          end
          want_en[W-1-i] = 1'b1;
          if (t >= b.u0 && t <= b.u1) begin
            want_data[W-1-i] = b.bits[t-b.u0];
          end
          if (b.abandoned && word.e >= b.flush_edge) begin
            may_zero[W-1-i] = 1'b1;
          end
        end
      end
    end
    if (((word.data ^ want_data) & ~(may_zero & ~word.en)) != '0 ||
        ((word.en ^ want_en) & ~(may_zero & ~word.en)) != '0) begin
      if (errors < 20) begin
        $display("FAIL word at tau %0d edge %0d: data %h en %h, expected data %h en %h", word.t,
                 word.e, word.data, word.en, want_data, want_en);
      end
      errors++;
    end
    checked_words++;
  endfunction

  // pair coverage: a word holding the end of one window and the start of the next
  function automatic void note_pairs(taken_t word);
    burst_c a;
    burst_c b;
    for (int j = check_low; j + 1 < bursts.size(); j++) begin
      a = bursts[j];
      b = bursts[j+1];
      if (a.abandoned || b.abandoned) begin
        continue;
      end
      if (a.u1 >= word.t && a.u1 < word.t + W - 1 && b.u0 == a.u1 + 1) begin
        pair_hits[0][b.u0-word.t]++;
      end
      if (a.last >= word.t && a.last < word.t + W - 1 && b.first == a.last + 1) begin
        pair_hits[1][b.first-word.t]++;
      end
    end
  endfunction

  function automatic void check_progress(longint e);
    bit ready;
    while (finalize_ptr < bursts.size() && burst_ready_to_check(
        bursts[finalize_ptr], e
    )) begin
      if (!bursts[finalize_ptr].finalized) begin
        finalize(bursts[finalize_ptr]);
      end
      finalize_ptr++;
    end
    while (taken_log.size() > 0) begin
      check_word(taken_log[0], ready);
      if (!ready) begin
        break;
      end
      note_pairs(taken_log[0]);
      void'(taken_log.pop_front());
      while (check_low < bursts.size() && bursts[check_low].finalized &&
             (bursts[check_low].last < taken_log_front_t() ||
              (bursts[check_low].abandoned &&
               e > bursts[check_low].flush_edge + FLUSH_ZERO + 8))) begin
        check_low++;
      end
    end
  endfunction

  function automatic longint taken_log_front_t();
    return (taken_log.size() > 0) ? taken_log[0].t : tau(edge_count);
  endfunction

  // cover points of each checked burst: final codeword words (58 for a full
  // one), profile, and in XG-PON the line cycle of the strobe period that
  // holds the first and the last bit

  int cover_final_words;
  int cover_profile;
  int cover_first_cycle;
  int cover_last_cycle;

  covergroup cg_us_builder_bursts;
    cp_final_words: coverpoint cover_final_words {bins words[] = {[0 : CW_WORDS]};}
    cp_profile: coverpoint cover_profile {bins profile[] = {[0 : PROFILES - 1]};}
    cp_first_cycle: coverpoint cover_first_cycle {bins cycle[] = {[0 : 3]};}
    cp_last_cycle: coverpoint cover_last_cycle {bins cycle[] = {[0 : 3]};}
  endgroup

  cg_us_builder_bursts us_builder_bursts = new;

  function automatic int strobe_cycle(longint t);
    return int'(((t - origin) / STEP - longint'(phase)) & 3);
  endfunction

  function automatic void cover_burst(burst_c b);
    cover_final_words = !b.fec ? -1 : (b.length % CW_WORDS == 0 ? CW_WORDS : b.length % CW_WORDS);
    cover_profile = b.profile;
    cover_first_cycle = R == 1 ? -1 : strobe_cycle(b.u0);
    cover_last_cycle = R == 1 ? -1 : strobe_cycle(b.u1);
    us_builder_bursts.sample();
  endfunction

  // outcome check

  hbl_us_outcome_t outcome_log  [$];
  longint          outcome_edges[$];

  function automatic void check_outcomes();
    burst_c            b;
    hbl_grant_status_e want;
    while (outcome_log.size() > 0 && outcome_count < bursts.size() &&
           bursts[outcome_count].finalized) begin
      b = bursts[outcome_count];
      if (b.abandoned || b.cut) begin
        want = HBL_GRANT_ABANDONED;
      end else begin
        want = b.underrun ? HBL_GRANT_UNDERRUN : HBL_GRANT_SENT;
      end
      if (outcome_log[0].status != want || outcome_log[0].length_mismatch != b.mismatch) begin
        $display("FAIL outcome of burst %0d: %s mismatch %0d, expected %s mismatch %0d", b.index,
                 outcome_log[0].status.name(), outcome_log[0].length_mismatch, want.name(),
                 b.mismatch);
        errors++;
      end
      if (!b.packet.done || b.packet.last_edge >= outcome_edges[0] ||
          (!b.abandoned && b.last_taken >= outcome_edges[0])) begin
        $display("FAIL outcome of burst %0d at edge %0d before it was final", b.index,
                 outcome_edges[0]);
        errors++;
      end
      if (want == HBL_GRANT_SENT) cover_burst(b);
      case (want)
        HBL_GRANT_SENT:     count_sent++;
        HBL_GRANT_UNDERRUN: count_underrun++;
        default:            count_abandoned++;
      endcase
      count_mismatch += b.mismatch;
      checked_bursts++;
      void'(outcome_log.pop_front());
      void'(outcome_edges.pop_front());
      outcome_count++;
    end
  endfunction

  // burst_ready: fewer than BUILDER_BURSTS issued bursts whose window has not ended
  function automatic bit expect_ready(longint e);
    int held;
    burst_c b;
    held = 0;
    while (held_low < bursts.size() &&
           (bursts[held_low].abandoned ? bursts[held_low].flush_edge :
            bursts[held_low].last_taken) < e) begin
      held_low++;
    end
    for (int j = held_low; j < bursts.size(); j++) begin
      b = bursts[j];
      if ((b.abandoned ? b.flush_edge : b.last_taken) > e) begin
        held++;
      end
    end
    return held < BUILDER_BURSTS;
  endfunction

  bit quiet;

  task automatic run_until_drained(longint limit);
    longint stop;
    stop = edge_count + limit;
    while ((plan.size() > 0 || pending != null || outcome_count < bursts.size() ||
            source_ptr < packets.size()) && edge_count < stop) begin
      @(negedge clk);
    end
    if (edge_count >= stop) begin
      $display("FAIL drain timed out: %0d planned, %0d of %0d outcomes", plan.size(),
               outcome_count, bursts.size());
      errors++;
    end
  endtask

  task automatic wait_edges(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drive_inputs();
    longint e;
    edge_count++;
    e = edge_count;
    if (beat_taken) begin
      s_axis_tvalid = 1'b0;
      beat_taken    = 1'b0;
    end
    if (burst_taken) begin
      burst_valid = 1'b0;
      burst_taken = 1'b0;
    end
    now       = US_TIME_BITS'(tau(e) & TIME_MASK);
    tx_strobe = strobe_at(e);

    // flush at its planned time
    flush     = flush_now(e);
    if (flush) begin
      flush_armed = 1'b0;
    end

    schedule(e);
    if (pending != null && !burst_valid && tau(e) >= pending_issue && !flush) begin
      burst_valid   = 1'b1;
      burst.tag     = 8'(pending.index);
      burst.start   = US_TIME_BITS'(pending.u0 & TIME_MASK);
      burst.length  = 16'(pending.length);
      burst.profile = 3'(pending.profile);
      burst.bank    = 1'(pending.bank);
      burst.fec_on  = pending.fec;
      burst.seed    = 58'(pending.seed);
      burst.lead    = 12'(pending.lead);
      burst.lag     = 12'(pending.lag);
    end
    drive_source(e);
  endtask

  function automatic bit flush_now(longint e);
    return flush_armed && tau(e) >= flush_time;
  endfunction

  // outputs sampled after the inputs have settled, for the coming edge
  task automatic sample_outputs();
    longint e;
    burst_c b;
    taken_t word;
    int     waiting;
    begin
      e = edge_count;
      // taken transmit word
      if (taken_at(e)) begin
        word.t    = tau(e);
        word.e    = e;
        word.data = tx_data;
        word.en   = tx_en;
        if (R > 1 && phase_edge >= 0 && e >= phase_edge && e < phase_edge + 4 * 5) begin
          // the first strobe of a new phase is not checked, the next four are idle
          if (e >= phase_edge + 4 && tx_en != '0) begin
            $display("FAIL tx_en %h at strobe edge %0d after a change of phase", tx_en, e);
            errors++;
          end
        end else begin
          taken_log.push_back(word);
        end
      end
      if (R > 1 && !phase_known && tx_en != '0) begin
        $display("FAIL tx_en before the first strobe");
        errors++;
      end
      if (R > 1 && !last_strobe && (tx_data !== last_data || tx_en !== last_en)) begin
        $display("FAIL transmit outputs changed at edge %0d, not after a strobe", e - 1);
        errors++;
      end
      last_strobe = tx_strobe;
      last_data   = tx_data;
      last_en     = tx_en;

      // burst_ready
      waiting     = bursts.size() - outcome_count - outcome_log.size() - int'(outcome_valid);
      if (waiting >= RECORDS) begin
        waiting_full++;
      end
      if (!flush && (phase_edge < 0 || e < phase_edge - 4 || e > phase_edge + 4) &&
          burst_ready !== (expect_ready(
              e
          ) && waiting < RECORDS)) begin
        $display("FAIL burst_ready %0b at edge %0d, expected %0b", burst_ready, e, !burst_ready);
        errors++;
      end

      // issue handshake
      if (burst_valid && burst_ready) begin
        b            = pending;
        b.issue_edge = e;
        b.last_taken = take_edge(b.last);
        b.packet     = make_packet(next_spec);
        bursts.push_back(b);
        packets.push_back(b.packet);
        previous_u0 = b.u0;
        previous_last = b.last;
        have_previous = 1'b1;
        b.compliant = compliant_phase && next_spec.stall_at < 0 &&
            next_spec.packet_words == next_spec.length;
        if (next_spec.flush_burst) begin
          flush_time  = b.u0 + next_spec.flush_offset;
          flush_armed = 1'b1;
        end
        pending     = null;
        burst_taken = 1'b1;
      end

      // flush: every burst whose window has not ended is abandoned
      if (flush) begin
        foreach (bursts[j]) begin
          if (bursts[j].issue_edge < e && bursts[j].last_taken > e && !bursts[j].abandoned) begin
            bursts[j].abandoned  = 1'b1;
            bursts[j].flush_edge = e;
          end
        end
        have_previous = 1'b0;
      end

      // payload handshake
      if (s_axis_tvalid && s_axis_tready) begin
        source_accepted(e);
        beat_taken = 1'b1;
      end
      if (s_axis_tready) begin
        duty_history.push_back(s_axis_tvalid);
        if (duty_history.size() > 15) begin
          void'(duty_history.pop_front());
        end
      end

      // outcomes
      if (outcome_valid) begin
        outcome_log.push_back(outcome);
        outcome_edges.push_back(e);
      end

      check_progress(e);
      check_outcomes();

      if (e > WATCHDOG_EDGES) begin
        $display("FAIL watchdog at edge %0d", e);
        $fatal(1);
      end
    end
  endtask

  // inputs change at the falling edge
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        drive_inputs();
        #1;
        sample_outputs();
      end
    end
  end

  // profiles

  function automatic void set_profiles(int bank, bit wide_repeats);
    for (int p = 0; p < MAX_PROFILES; p++) begin
      profiles[bank][p].preamble  = {$urandom(), $urandom()};
      profiles[bank][p].delimiter = {$urandom(), $urandom()};
      if (p == 0) begin
        profiles[bank][p].repeats = '0;
      end else if (p == 1 && wide_repeats) begin
        profiles[bank][p].repeats = 8'd255;
      end else begin
        profiles[bank][p].repeats = 8'($urandom_range(1, 6));
      end
    end
  endfunction

  // A new strobe phase. The four strobes after the first one of the new phase
  // take words with tx_en 0, and every burst whose window meets them is
  // abandoned with tx_en 0 for the rest of its window.
  task automatic change_phase();
    longint change;
    longint blank_first;
    longint blank_last;
    phase      = (phase + $urandom_range(1, 3)) % 4;
    phase_edge = edge_count + 1;
    while (!strobe_at(
        phase_edge
    )) begin
      phase_edge++;
    end
    change      = tau(phase_edge);
    blank_first = change + W;
    blank_last  = change + 5 * W - 1;
    foreach (bursts[j]) begin
      if (!bursts[j].abandoned && bursts[j].last + W >= change) begin
        bursts[j].last_taken = take_edge(bursts[j].last);
        if (bursts[j].first <= blank_last && bursts[j].last >= blank_first) begin
          count_cut++;
          if (bursts[j].u0 > blank_last) begin
            count_cut_lead++;
          end
          bursts[j].cut      = 1'b1;
          bursts[j].cut_edge = phase_edge + 4;
        end
      end
    end
  endtask

  // test sequence

  task automatic random_traffic(int count, int max_length);
    for (int i = 0; i < count; i++) begin
      plan_burst(random_spec(max_length));
    end
    run_until_drained(64'd2_000_000);
  endtask

  initial begin
    spec_c s;
    int    seed_value;
    int    target;
    if ($value$plusargs("seed=%d", seed_value)) begin
      void'($urandom(seed_value));
    end
    make_generator();
    for (int k = 0; k < 2; k++) begin
      pair_hits[k] = new[W];
    end
    errors          = 0;
    count_cut       = 0;
    count_cut_lead  = 0;
    waiting_full    = 0;
    edge_count      = 0;
    phase           = $urandom_range(3);
    phase_edge      = -1;
    last_strobe     = 1'b1;
    phase_known     = 1'b0;
    origin          = longint'(TIME_MASK) + 1 - 64'd300_000 + $urandom_range(1000);
    rst_n           = 1'b0;
    now             = US_TIME_BITS'(origin & TIME_MASK);
    tx_strobe       = 1'b0;
    burst_valid     = 1'b0;
    burst           = '0;
    flush           = 1'b0;
    s_axis_tvalid   = 1'b0;
    s_axis_tdata    = '0;
    s_axis_tkeep    = '0;
    s_axis_tlast    = 1'b0;
    duty_low        = 1'b0;
    duty_percent    = 60;
    bank_in_use     = 0;
    compliant_phase = 1'b1;
    beat_taken      = 1'b0;
    burst_taken     = 1'b0;
    have_previous   = 1'b0;
    flush_armed     = 1'b0;
    pending         = null;
    set_profiles(0, 1'b1);
    set_profiles(1, 1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_edges(40);
    phase_known = 1'b1;

    // random traffic with a source at the stated duty
    $display("random traffic");
    random_traffic(120, 300);

    // every short final codeword, one full codeword and a few longer bursts
    $display("codeword lengths");
    for (int m = 1; m <= CW_WORDS + 2; m++) begin
      s              = random_spec(1);
      s.fec          = 1'b1;
      s.length       = (m <= CW_WORDS) ? m : CW_WORDS * (m - CW_WORDS + 1) + $urandom_range(0, 57);
      s.packet_words = s.length;
      s.profile      = $urandom_range(PROFILES - 1);
      s.adjacent     = 1'b1;
      plan_burst(s);
    end
    for (int m = 1; m < CW_WORDS; m++) begin
      s              = random_spec(1);
      s.fec          = 1'b1;
      s.length       = CW_WORDS * $urandom_range(1, 3) + m;
      s.packet_words = s.length;
      plan_burst(s);
    end
    run_until_drained(64'd2_000_000);

    // two bursts in one transmit word at every bit position, data and window
    $display("bursts sharing a word");
    for (int k = 0; k < 2; k++) begin
      for (int pos = 0; pos < W; pos++) begin
        s              = random_spec(1);
        s.length       = $urandom_range(20, 40);
        s.packet_words = s.length;
        s.lag          = (k == 0) ? 0 : $urandom_range(0, 300);
        s.align        = pos;
        s.align_window = k == 1;
        s.adjacent     = 1'b1;
        plan_burst(s);
        s              = random_spec(1);
        s.length       = $urandom_range(12, 40);
        s.packet_words = s.length;
        s.lead         = (k == 0) ? 0 : $urandom_range(0, 300);
        s.adjacent     = 1'b1;
        s.issue_extra  = 0;
        plan_burst(s);
      end
      run_until_drained(64'd2_000_000);
    end

    // underrun by a stalled packet, a short packet, a long packet
    $display("underrun and length mismatch");
    compliant_phase = 1'b0;
    for (int k = 0; k < 6; k++) begin
      s              = random_spec(200);
      s.length       = $urandom_range(20, 300);
      s.packet_words = s.length;
      s.stall_at     = $urandom_range(0, s.length - 1);
      s.stall_edges  = 4 * s.length + 400 * R;
      plan_burst(s);
      plan_burst(random_spec(100));
      s = random_spec(200);
      s.packet_words = $urandom_range(0, s.length - 1);
      plan_burst(s);
      plan_burst(random_spec(100));
      s = random_spec(200);
      s.packet_words = s.length + $urandom_range(1, 300);
      plan_burst(s);
      plan_burst(random_spec(100));
    end
    run_until_drained(64'd2_000_000);

    // a packet longer than the received-word count can hold
    $display("packet past the word count");
    s = random_spec(200);
    s.packet_words = (1 << (hbl_pkg::GRANT_WORD_BITS + 1)) + $urandom_range(1, 300);
    plan_burst(s);
    plan_burst(random_spec(100));
    run_until_drained(64'd2_000_000);

    // flush before and inside a burst, each followed by exact bursts
    $display("flush");
    for (int k = 0; k < 8; k++) begin
      random_traffic($urandom_range(0, 3), 200);
      s = random_spec(300);
      s.length = $urandom_range(50, 400);
      s.packet_words = s.length;
      s.flush_burst = 1'b1;
      s.flush_offset = (k % 4 == 0) ? -longint'($urandom_range(1, 2000)) :
          longint'($urandom_range(0, 32 * s.length));
      plan_burst(s);
      plan_burst(random_spec(100));
      plan_burst(random_spec(100));
      run_until_drained(64'd2_000_000);
      wait_edges(200);
    end
    random_traffic(10, 200);

    // the other bank, with the widest repeat count
    $display("second bank");
    compliant_phase = 1'b1;
    set_profiles(1, 1'b1);
    bank_in_use = 1;
    random_traffic(40, 300);

    // a source below the stated duty
    $display("slow source");
    compliant_phase = 1'b0;
    duty_low        = 1'b1;
    duty_percent    = (R == 1) ? 35 : 9;
    random_traffic(60, 300);
    duty_low     = 1'b0;
    duty_percent = 60;
    random_traffic(20, 200);

    // 32 outcomes held back by a stopped source
    $display("outcomes waiting for their packets");
    duty_low     = 1'b1;
    duty_percent = 0;
    for (int i = 0; i < RECORDS; i++) begin
      s              = random_spec(1);
      s.length       = $urandom_range(1, 8);
      s.packet_words = s.length;
      s.gap          = 0;
      s.adjacent     = 1'b1;
      s.issue_extra  = 0;
      plan_burst(s);
    end
    while (plan.size() > 0 || pending != null ||
           bursts[bursts.size()-1].last_taken + 200 > edge_count) begin
      wait_edges(1);
    end
    duty_low     = 1'b0;
    duty_percent = 60;
    run_until_drained(64'd2_000_000);
    compliant_phase = 1'b1;

    // change of strobe phase while idle, while a burst is sent, and in the
    // lead and the lag of a window
    if (R > 1) begin
      $display("strobe phase change");
      for (int k = 0; k < 4; k++) begin
        if (k < 2) begin
          wait_edges(400);
          change_phase();
          wait_edges(100);
          random_traffic(20, 200);
        end else begin
          for (int i = 0; i < 6; i++) begin
            s              = random_spec(300);
            s.length       = $urandom_range(100, 300);
            s.packet_words = s.length;
            plan_burst(s);
          end
          while (!(bursts.size() > 0 && bursts[bursts.size()-1].u0 + 200 < tau(
              edge_count
          ) && bursts[bursts.size()-1].last > tau(
              edge_count
          ))) begin
            wait_edges(1);
          end
          change_phase();
          run_until_drained(64'd2_000_000);
        end
      end
      for (int k = 0; k < 4; k++) begin
        target         = bursts.size();
        s              = random_spec(100);
        s.length       = $urandom_range(20, 100);
        s.packet_words = s.length;
        s.lead         = (k % 2 == 0) ? 4000 : $urandom_range(0, 100);
        s.lag          = (k % 2 == 0) ? $urandom_range(0, 100) : 4000;
        s.adjacent     = 1'b0;
        s.gap          = 20000;
        plan_burst(s);
        s          = random_spec(100);
        s.adjacent = 1'b0;
        s.gap      = 20000;
        plan_burst(s);
        while (bursts.size() <= target || !((k % 2 == 0) ? (bursts[target].first + 2 * W < tau(
            edge_count
        ) && tau(
            edge_count
        ) + 40 * W < bursts[target].u0) : (bursts[target].u1 + 2 * W < tau(
            edge_count
        ) && tau(
            edge_count
        ) + 8 * W < bursts[target].last))) begin
          wait_edges(1);
        end
        change_phase();
        run_until_drained(64'd2_000_000);
      end
    end

    wait_edges(500);
    check_progress(edge_count);
    check_outcomes();

    if (taken_log.size() > 4 * W) begin
      $display("FAIL %0d transmit words left unchecked", taken_log.size());
      errors++;
    end
    if (outcome_count != bursts.size() || outcome_log.size() != 0) begin
      $display("FAIL %0d outcomes for %0d bursts, %0d unmatched", outcome_count, bursts.size(),
               outcome_log.size());
      errors++;
    end
    for (int k = 0; k < 2; k++) begin
      for (int pos = 1; pos < W; pos++) begin
        if (pair_hits[k][pos] == 0) begin
          $display("FAIL no word held two %s at bit %0d", (k == 0) ? "bursts" : "windows", pos);
          errors++;
        end
      end
    end
    if (R > 1 && (count_cut == 0 || count_cut_lead == 0)) begin
      $display("FAIL no burst was in flight at a change of strobe phase, or none in its lead");
      errors++;
    end
    if (waiting_full == 0) begin
      $display("FAIL 32 bursts never waited for their outcome");
      errors++;
    end
    if (count_underrun == 0 || count_abandoned == 0 || count_mismatch == 0) begin
      $display("FAIL a case was not reached: %0d underrun, %0d abandoned, %0d mismatch",
               count_underrun, count_abandoned, count_mismatch);
      errors++;
    end
    $display("%0d bursts: %0d sent, %0d underrun, %0d abandoned, %0d length mismatch",
             bursts.size(), count_sent, count_underrun, count_abandoned, count_mismatch);
    $display("%0d transmit words checked", checked_words);
    if (R > 1) begin
      $display("%0d bursts cut by a change of strobe phase", count_cut);
    end
    if (errors == 0) begin
      $display("PASS tb_us_burst_builder");
    end else begin
      $display("FAIL tb_us_burst_builder with %0d errors", errors);
    end
    $finish;
  end

endmodule
