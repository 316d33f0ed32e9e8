#include "onu_us_env.h"

#include <algorithm>
#include <cinttypes>

namespace onu {

namespace {

// word bits covering upstream bits lo..hi of a word whose bit W-1 is `base`
uint64_t span_mask(int64_t base, unsigned width, int64_t lo, int64_t hi) {
  lo = std::max(lo, base);
  hi = std::min(hi, base + int64_t(width) - 1);
  if (lo > hi) return 0;
  const unsigned count = unsigned(hi - lo + 1);
  const unsigned shift = unsigned(base + int64_t(width) - 1 - hi);
  const uint64_t ones = count == 64 ? ~uint64_t(0) : ((uint64_t(1) << count) - 1);
  return ones << shift;
}

}  // namespace

// environment

OnuUsEnv::OnuUsEnv(OnuBench& onu_bench, const SduSourceOptions& source_options)
    : h(onu_bench.h),
      bench(onu_bench),
      source(source_options),
      scheduler_(UsTiming(UsBuild())) {
  build_.xgspon = h.xgspon();
  build_.width = unsigned(h.width());
  build_.max_grants = h.max_grants();
  build_.max_eqd_frames = h.max_eqd_frames();
  build_.profiles = h.profiles();
  rules_ = us_rules(build_.xgspon);
  source.options().align = rules_.align;
  olt.set_rules(rules_);
  strobe_phase_ = unsigned(h.random_below(4));
  scheduler_ = UsScheduler(UsTiming(build_, strobe_phase_));
  config_.profile_count = build_.profiles;
  if (source.options().width != build_.width) h.fatal("onu_us: SDU source options for W = " +
                                                      std::to_string(source.options().width));

  const uint32_t value = bench.read(xgtc_reg(HBL_XGTC_BUILD_OFFSET));
  alloc_ids_ = HBL_FIELD_GET(value, HBL_XGTC_BUILD_ALLOC_IDS);
  max_allocs_ = HBL_FIELD_GET(value, HBL_XGTC_BUILD_MAX_ALLOCS);
  ploam_tx_depth_ = HBL_FIELD_GET(value, HBL_XGTC_BUILD_PLOAM_TX_DEPTH);
  if (alloc_ids_ == 0 || max_allocs_ == 0) h.fatal("onu_us: BUILD reads " + hex(value));
  lost_bursts_.assign(alloc_ids_, 0);
  lost_bytes_.assign(alloc_ids_, 0);

  // the bench's own line-output handler runs the descriptor scoreboard
  // before this one
  inner_rx_ = h.rx_source;
  inner_cycle_ = h.on_line_cycle;
  h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) { on_rx(cycle, data, sd); };
  h.on_line_cycle = [this](uint64_t cycle, const AxiBeat* beat, bool slip) { on_cycle(cycle, beat, slip); };
  h.us_source = [this](uint64_t cycle, LineInputs& in) { on_inputs(cycle, in); };
  bench.on_outputs = [this](const LineOutputs& out) { on_outputs(out); };
  bench.on_grant = [this](const BwmapGrant& grant) { take_grant(grant); };
}

OnuUsEnv::~OnuUsEnv() {
  h.rx_source = inner_rx_;
  h.on_line_cycle = inner_cycle_;
  h.us_source = nullptr;
  bench.on_outputs = nullptr;
  bench.on_grant = nullptr;
}

void OnuUsEnv::fail(const std::string& what) const {
  if (++faults_ <= 40) h.fail("onu_us: " + what);
}

// configuration

// the frame from which a register written now applies
uint64_t OnuUsEnv::next_sfc() const { return started_ ? bench.line_sfc() + 1 : 0; }

void OnuUsEnv::set_alloc_entry(unsigned index, uint32_t alloc_id, bool random_delay, bool valid) {
  if (h.line_reset()) return;
  if (index >= alloc_ids_) h.fatal("onu_us: Alloc-ID entry " + std::to_string(index));
  bench.write(xgtc_reg(HBL_XGTC_ALLOC_ENTRY_OFFSET(index)),
              HBL_FIELD_SET(HBL_XGTC_ALLOC_ENTRY_ALLOC_ID, alloc_id) |
                  HBL_FIELD_SET(HBL_XGTC_ALLOC_ENTRY_RANDOM_DELAY, random_delay) |
                  HBL_FIELD_SET(HBL_XGTC_ALLOC_ENTRY_VALID, valid));
  OnuConfig wanted = bench.config;
  AllocEntry& entry = wanted.allocs[index];
  entry.valid = valid;
  entry.alloc_id = alloc_id & HBL_XGTC_ALLOC_ENTRY_ALLOC_ID_MASK;
  entry.random_delay = random_delay;
  bench.expect_config(wanted, next_sfc());
}

// both banks end up holding the profiles, as no grant is outstanding
void OnuUsEnv::set_profiles(const std::vector<UsProfile>& profiles) {
  for (int round = 0; round < 2; ++round) {
    for (unsigned p = 0; p < build_.profiles && p < profiles.size(); ++p) {
      const uint32_t base = HBL_PROFILE_OFFSET(p);
      bench.write(base + 0, uint32_t(profiles[p].preamble >> 32));
      bench.write(base + 4, uint32_t(profiles[p].preamble));
      bench.write(base + 8, profiles[p].repeats & HBL_PROFILE_REPEATS_MASK);
      bench.write(base + 12, uint32_t(profiles[p].delimiter >> 32));
      bench.write(base + 16, uint32_t(profiles[p].delimiter));
    }
    bench.write(HBL_PROFILE_BANK_OFFSET, HBL_PROFILE_BANK_COMMIT_MASK);
  }
  for (unsigned p = 0; p < build_.profiles && p < profiles.size(); ++p) config_.profiles[p] = profiles[p];
  profiles_ = profiles;
  profiles_set_ = true;
}

void OnuUsEnv::set_fec(unsigned mask) {
  bench.write(xgtc_reg(HBL_XGTC_FEC_CTRL_OFFSET), mask & HBL_XGTC_FEC_CTRL_FEC_ON_MASK);
  OnuConfig wanted = bench.config;
  wanted.fec_on = mask & HBL_XGTC_FEC_CTRL_FEC_ON_MASK;
  bench.expect_config(wanted, next_sfc());
  fec_ = mask;
}

void OnuUsEnv::set_sn_delay(uint32_t delay) {
  bench.write(xgtc_reg(kSnDelayOffset), delay & kSnDelayMask);
  staged_delay_ = delay & kSnDelayMask;
}

bool OnuUsEnv::referenced(unsigned bank) const {
  const auto holds = [bank](const ExpectedBurst& burst) {
    return !burst.allocations.empty() && burst.allocations.front().ploamu && burst.pair_bank == bank;
  };
  for (const ExpectedBurst& burst : expected_) {
    if (holds(burst)) return true;
  }
  for (const Pending& pending : pending_) {
    if (holds(pending.burst)) return true;
  }
  for (const Burst& burst : bursts_) {
    if (holds(burst.expected) && !burst.finalized && burst.packet.size() <= kPloamWords) return true;
  }
  return false;
}

bool OnuUsEnv::pair_busy() const { return referenced(bank_in_force_ ^ 1); }

// The bench's model counts no references while grants flow, so it is given
// the accepted commits only, as decided here.
bool OnuUsEnv::commit_pair(const PloamMessage& message, uint32_t delay) {
  set_sn_delay(delay);
  for (unsigned k = 0; k < kPloamWords; ++k) {
    const uint32_t word = uint32_t(message[4 * k]) << 24 | uint32_t(message[4 * k + 1]) << 16 |
                          uint32_t(message[4 * k + 2]) << 8 | message[4 * k + 3];
    bench.write(xgtc_reg(HBL_XGTC_PLOAM_TX_DATA_OFFSET(k)), word);
  }
  const bool refused = pair_busy();
  bench.write(xgtc_reg(HBL_XGTC_PLOAM_TX_CTRL_OFFSET), HBL_XGTC_PLOAM_TX_CTRL_DEFAULT_MASK);
  if (refused) {
    ++stats_.pair_refusals;
    return false;
  }
  bench.expect_pair(staged_delay_, next_sfc(), message);
  ++stats_.pair_commits;
  bank_in_force_ ^= 1;
  banks_[bank_in_force_].message = message;
  banks_[bank_in_force_].delay = staged_delay_;
  default_written_ = message;
  default_delay_ = staged_delay_;
  default_set_ = true;
  return true;
}

void OnuUsEnv::set_timing(uint32_t response, uint32_t eq_delay) {
  bench.write(HBL_RESPONSE_TIME_OFFSET, response);
  bench.write(HBL_EQ_DELAY_OFFSET, eq_delay);
  response_.clear(us_response_stored(response));
  eq_delay_.clear(us_eq_delay_stored(build_, eq_delay));
  response_written_ = response;
  eq_delay_written_ = eq_delay;
}

void OnuUsEnv::change_eq_delay(uint32_t eq_delay) {
  UsRegisterWrite record;
  record.start_edge = h.line_cycle();
  bench.write(HBL_EQ_DELAY_OFFSET, eq_delay);
  record.done_edge = h.line_cycle();
  record.value = us_eq_delay_stored(build_, eq_delay);
  eq_delay_.write(record);
  eq_delay_written_ = eq_delay;
}

void OnuUsEnv::set_profile_count(uint32_t value) {
  bench.write(HBL_PROFILE_COUNT_OFFSET, value);
  config_.profile_count = us_profile_count_stored(build_, value);
  profile_count_written_ = value;
}

void OnuUsEnv::set_laser(unsigned lead, unsigned lag) {
  const uint32_t value = (HBL_FIELD_SET(HBL_LASER_CTRL_LEAD, lead) & HBL_LASER_CTRL_LEAD_MASK) |
                         (HBL_FIELD_SET(HBL_LASER_CTRL_LAG, lag) & HBL_LASER_CTRL_LAG_MASK);
  bench.write(HBL_LASER_CTRL_OFFSET, value);
  config_.lead = HBL_FIELD_GET(value, HBL_LASER_CTRL_LEAD);
  config_.lag = HBL_FIELD_GET(value, HBL_LASER_CTRL_LAG);
  laser_written_ = value;
}

void OnuUsEnv::set_issue_lead(uint32_t value) {
  bench.write(HBL_ISSUE_LEAD_OFFSET, value);
  config_.issue_lead = us_issue_lead_stored(value);
  issue_lead_written_ = value;
}

void OnuUsEnv::set_ind(uint32_t value) {
  ind_written_ = value;
  bench.write(xgtc_reg(HBL_XGTC_IND_OFFSET), value);
  ind_ = value & (HBL_XGTC_IND_DYING_GASP_MASK | HBL_XGTC_IND_RESERVED_MASK);
}

void OnuUsEnv::set_sync(const SyncConfig& config) {
  bench.write(HBL_SYNC_CTRL_OFFSET, config.to_register());
  bench.phy.set_sync_config(config);
  sync_ = config;
  sync_written_ = config;
  sync_set_ = true;
}

void OnuUsEnv::enable() {
  bench.write(HBL_US_CTRL_OFFSET, HBL_US_CTRL_ENABLE_MASK);
  config_.enable = true;
  config_enable_ = true;
}

void OnuUsEnv::ploam_send(const PloamMessage& message) {
  for (unsigned k = 0; k < kPloamWords; ++k) {
    const uint32_t word = uint32_t(message[4 * k]) << 24 | uint32_t(message[4 * k + 1]) << 16 |
                          uint32_t(message[4 * k + 2]) << 8 | message[4 * k + 3];
    bench.write(xgtc_reg(HBL_XGTC_PLOAM_TX_DATA_OFFSET(k)), word);
  }
  bench.write(xgtc_reg(HBL_XGTC_PLOAM_TX_CTRL_OFFSET), HBL_XGTC_PLOAM_TX_CTRL_SEND_MASK);
  if (ploam_fifo_.size() < ploam_tx_depth_) ploam_fifo_.push_back(message);
}

void OnuUsEnv::ploam_default(const PloamMessage& message) {
  if (!commit_pair(message, staged_delay_)) fail("stimulus: default message committed while its bank is referenced");
}

// stimulus

const TxFrame& OnuUsEnv::send_map(const std::vector<Allocation>& map) {
  XgtcFrameSpec spec = bench.empty_spec();
  spec.bwmap = map;
  const uint64_t index = bench.line.frames().size();
  const TxFrame& sent = bench.send(build_frame(spec));
  last_map_ = index;
  return sent;
}

// Quiet frames follow the last map so that the line stays in sync until
// its bursts are out, as a loss of sync would flush them.
void OnuUsEnv::start() {
  const unsigned tail = 2 + (eq_delay_.latest() + response_.latest()) / unsigned(kFrameBits);
  for (unsigned i = 0; i < tail; ++i) bench.send_quiet();
  started_ = true;
  bench.start();
}

void OnuUsEnv::run_out(uint64_t extra_cycles) {
  bench.run_past(bench.line.frames()[last_map_], extra_cycles);
  const uint64_t limit = h.line_cycle() + 4 * kFrameBits / build_.width;
  while ((!pending_.empty() || !bursts_.empty()) && h.line_cycle() < limit) h.run_line_cycles(256);
}

// Frame arrivals from the word just delivered, T = eW + s + o, so that
// slips, drops and lost words move them as they move the line.
void OnuUsEnv::take_word(uint64_t cycle, bool lost) {
  const auto& frames = bench.line.frames();
  const int64_t width = int64_t(build_.width);
  const int64_t end = bench.serdes.next_line_bit();
  while (arrivals_.size() < frames.size() && int64_t(frames[arrivals_.size()].line_bit) < end) {
    const TxFrame& frame = frames[arrivals_.size()];
    const int64_t position = int64_t(frame.line_bit) - (end - width);
    FrameArrival arrival;
    arrival.psync_edge = cycle;
    arrival.phase = bench.serdes.slip_phase();
    arrival.position = unsigned(std::max<int64_t>(position, 0));
    arrival.arrival = int64_t(cycle) * width + arrival.phase + arrival.position;
    arrival.sfc = frame.spec.sfc;
    arrival.lost = lost || position < 0;
    arrivals_.push_back(arrival);
    frame_arrived(arrivals_.size() - 1);
  }
}

// With the confirm count of 1 the first frame after the start, a line
// reset or a loss of signal is the candidate and the ones after it are in
// sync, in either mode, which gives the PHY's frame table.
void OnuUsEnv::frame_arrived(size_t index) {
  FrameArrival& arrival = arrivals_[index];
  arrival.epoch = epoch_;
  if (h.line_reset() || arrival.lost) return;
  if (loss_ && arrival.psync_edge >= loss_edge_ && arrival.psync_edge <= loss_end_edge_) return;
  if (candidate_) {
    candidate_ = false;
    return;
  }
  arrival.in_sync = true;
}

// a descriptor and its allocation list as the bench's model predicts them
// from the map the PHY model delivered
void OnuUsEnv::take_grant(const BwmapGrant& predicted) {
  if (h.line_reset()) return;
  size_t frame = arrivals_.size();
  for (size_t i = arrivals_.size(); i-- > 0;) {
    if (arrivals_[i].sfc == predicted.sfc) {
      frame = i;
      break;
    }
  }
  if (frame == arrivals_.size()) {
    fail("descriptor predicted for SFC " + std::to_string(predicted.sfc) + ", a frame that has not arrived");
    return;
  }
  ExpectedBurst burst;
  UsGrant& grant = burst.grant;
  grant.tag = next_tag_++ & 0xFF;
  grant.sfc_low = predicted.sfc_low;
  grant.start = predicted.start;
  grant.start_ref = predicted.start_ref;
  grant.length = predicted.length;
  grant.profile = predicted.profile;
  grant.fec_on = predicted.fec_on;
  grant.seed = predicted.seed;
  burst.allocations = predicted.allocations;
  burst.frame = frame;
  burst.random_delay = predicted.random_delay;
  burst.start_time = predicted.start_time;
  burst.pair_bank = bank_in_force_;
  if (predicted.random_delay) burst.sn_delay = banks_[bank_in_force_].delay;
  const uint64_t start = uint64_t(rules_.unit_words) * burst.start_time + burst.sn_delay;
  grant.start = uint32_t(std::min<uint64_t>(start, 0xFFFF));
  grant.seed = (predicted.sfc & ((uint64_t(1) << 51) - 1)) << 7 | (burst.start_time & 0x7F);

  // the bench's pair model against this one
  const bool held = !burst.allocations.empty() && burst.allocations.front().ploamu;
  if (predicted.start != grant.start || predicted.pair != burst.pair_bank || predicted.pair_held != held) {
    fail("descriptor of SFC " + std::to_string(predicted.sfc) + ": the bench's model gives start " +
         std::to_string(predicted.start) + ", bank " + std::to_string(predicted.pair) +
         (predicted.pair_held ? " held" : "") + ", the pair model start " + std::to_string(grant.start) + ", bank " +
         std::to_string(burst.pair_bank) + (held ? " held" : ""));
  }
  expected_.push_back(burst);
}

void OnuUsEnv::on_rx(uint64_t cycle, uint64_t& data, bool& sd) {
  if (start_cycle_ < 0 && bench.serdes.started() && bench.serdes.words_since_start() == 0) {
    start_cycle_ = int64_t(cycle);
  }
  inner_rx_(cycle, data, sd);
  if (start_cycle_ >= 0) take_word(cycle, !sd);
}

// rx_slip: compatibility mode only, at least 32 cycles apart, and applied
// by the bench's SerDes
void OnuUsEnv::on_cycle(uint64_t cycle, const AxiBeat* beat, bool slip) {
  if (slip && !h.line_reset()) {
    ++slips_;
    if (!sync_.compat) fail("rx_slip pulsed at edge " + std::to_string(cycle) + " in internal mode");
    if (last_slip_edge_ >= 0 && int64_t(cycle) < last_slip_edge_ + 32) {
      fail("rx_slip pulses at edges " + std::to_string(last_slip_edge_) + " and " + std::to_string(cycle));
    }
    last_slip_edge_ = int64_t(cycle);
  }
  if (inner_cycle_) inner_cycle_(cycle, beat, slip);
}

void OnuUsEnv::check_sync(const std::string& where) {
  const uint32_t status = bench.read(HBL_SYNC_STATUS_OFFSET);
  const FrameArrival* synced = nullptr;
  for (size_t i = arrivals_.size(); i-- > 0 && !synced;) {
    if (arrivals_[i].in_sync && arrivals_[i].epoch == epoch_) synced = &arrivals_[i];
  }
  if (!synced) {
    fail(where + ": no frame in sync to check SYNC_STATUS " + hex(status) + " against");
    return;
  }
  const unsigned width = build_.width;
  const unsigned expected = sync_.compat ? unsigned(slips_ % width) : synced->position;
  const unsigned state = HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE);
  const unsigned offset = HBL_FIELD_GET(status, HBL_SYNC_STATUS_BIT_OFFSET);
  if (state != HBL_SYNC_STATE_SYNC || HBL_FIELD_GET(status, HBL_SYNC_STATUS_LOS) || offset != expected) {
    fail(where + ": SYNC_STATUS " + hex(status) + " (state " + std::to_string(state) + ", bit_offset " +
         std::to_string(offset) + "), expected sync at bit offset " + std::to_string(expected) + " (" +
         std::to_string(slips_) + " slips, frame at bit " + std::to_string(synced->position) + " of its word)");
  }
  if (sync_.compat && (synced->position != 0 || synced->phase != slips_ % width)) {
    fail(where + ": after " + std::to_string(slips_) + " slips the frame is at bit " +
         std::to_string(synced->position) + " of words slipped by " + std::to_string(synced->phase) +
         ", not at bit 0");
  }
}

UsFrameTable OnuUsEnv::table_at(uint64_t edge) const {
  UsFrameTable table(build_.table_frames());
  for (const FrameArrival& arrival : arrivals_) {
    if (!arrival.in_sync || arrival.epoch != epoch_ || arrival.psync_edge >= edge) continue;
    UsFrameTiming timing;
    timing.sfc = arrival.sfc;
    timing.psync_edge = arrival.psync_edge;
    timing.arrival = arrival.arrival;
    bool ambiguous = false;
    timing.response = response_.value_at(arrival.psync_edge, &ambiguous);
    timing.eq_delay = eq_delay_.value_at(arrival.psync_edge, &ambiguous);
    if (ambiguous) fail("stimulus: a timing register write in the open window of the frame at edge " +
                        std::to_string(arrival.psync_edge));
    table.add(timing);
  }
  return table;
}

void OnuUsEnv::on_inputs(uint64_t cycle, LineInputs& in) {
  in.tx_strobe = !build_.xgspon && (cycle & 3) == strobe_phase_;
  in.dying_gasp = dying_gasp_;
  if (h.line_reset()) {
    in.sdu_req_ready = false;
    in.s_sdu_tvalid = false;
    return;
  }
  in.sdu_req_ready = source.request_ready(cycle);
  const SduBeat beat = source.beat(cycle);
  const unsigned lanes = build_.lanes();
  in.s_sdu_tvalid = beat.valid;
  in.s_sdu_tdata = {};
  for (unsigned j = 0; j < lanes; ++j) in.s_sdu_tdata[lanes - 1 - j] = beat.words[j];
  in.s_sdu_tkeep = beat.keep;
  in.s_sdu_tlast = beat.last;
  in.s_sdu_tuser[0] = uint32_t(beat.tuser);
  in.s_sdu_tuser[1] = uint32_t(beat.tuser >> 32);
}

// descriptors

void OnuUsEnv::take_descriptor(const LineOutputs& out) {
  const OnuLink& link = out.link;
  if (!(link.grant_valid && link.grant_ready)) return;
  const UsGrant seen = UsGrant::unpack(link.grant);
  ++stats_.descriptors;
  if (expected_.empty()) bench.predict_now();
  if (expected_.empty()) {
    fail("descriptor " + seen.text() + " taken at edge " + std::to_string(out.cycle) + " with none expected");
    return;
  }
  Pending pending;
  pending.burst = expected_.front();
  expected_.pop_front();
  pending.accepted = out.cycle;
  const UsGrant& want = pending.burst.grant;
  if (seen.pack() != want.pack()) {
    fail("descriptor " + seen.text() + " at edge " + std::to_string(out.cycle) + ", expected " + want.text() +
         (pending.burst.random_delay ? " (random delay)" : ""));
  }
  pending_.push_back(pending);
}

// verdicts: the check edge skips edges with an outcome on the port
void OnuUsEnv::advance_head(const LineOutputs& out) {
  if (pending_.empty()) return;
  Pending& head = pending_.front();
  const uint64_t edge = out.cycle;
  const bool outcome = out.link.rsp_valid && !us_is_verdict(UsResponse::unpack(out.link.rsp).status);
  if (!head.checked) {
    int64_t base = int64_t(head.accepted) + kCheckLatency;
    if (last_verdict_edge_ >= 0) base = std::max(base, last_verdict_edge_ + 1);
    if (int64_t(edge) < base || outcome) return;
    head.verdict = scheduler_.check_at(head.burst.grant, edge, table_at(edge), config_);
    head.checked = true;
    head.edge_known = head.verdict.status != UsStatus::kIssued;
  }
  if (head.edge_known || outcome) return;
  if (scheduler_.can_issue(head.verdict, edge)) {
    head.edge_known = true;
    head.verdict.edge = edge;
  } else if (scheduler_.past_deadline(head.verdict, edge)) {
    head.edge_known = true;
    head.verdict.edge = edge;
    head.verdict.status = UsStatus::kLate;
  }
}

void OnuUsEnv::handle_response(const LineOutputs& out) {
  const UsResponse response = UsResponse::unpack(out.link.rsp);
  const uint64_t edge = out.cycle;
  if (us_is_verdict(response.status)) {
    ++stats_.verdicts[unsigned(response.status) & 15];
    if (pending_.empty()) {
      fail(std::string("verdict ") + us_status_name(response.status) + " at edge " + std::to_string(edge) +
           " with no descriptor waiting");
      return;
    }
    Pending& head = pending_.front();
    if (!head.checked) {
      fail("verdict for " + head.burst.grant.text() + " before its check edge");
      head.verdict = scheduler_.check_at(head.burst.grant, edge, table_at(edge), config_);
      head.edge_known = true;
      head.verdict.edge = edge;
    }
    // a grant of a frame from before a loss may be flushed, or find no
    // frame once the table has been dropped
    const bool stale = loss_ && arrivals_[head.burst.frame].psync_edge < loss_edge_;
    if (stale && response.status != UsStatus::kIssued) {
      if (response.tag != head.burst.grant.tag) {
        fail("verdict tag " + std::to_string(response.tag) + " for " + head.burst.grant.text());
      }
      if (response.status == UsStatus::kFlushed) ++stats_.flushed;
      else ++stats_.stale_rejected;
      ++stats_.rejected;
      last_verdict_edge_ = int64_t(edge);
      pending_.pop_front();
      return;
    }
    if (stale) head.verdict.edge = edge;
    const UsVerdict& expected = head.verdict;
    std::string faults;
    if (response.tag != head.burst.grant.tag) faults += " tag " + std::to_string(response.tag);
    if (response.status != expected.status) faults += std::string(" status ") + us_status_name(response.status);
    if (!head.edge_known) {
      faults += " before the issue conditions hold";
    } else if (edge != expected.edge) {
      faults += " at edge " + std::to_string(edge);
    }
    if (response.length_mismatch) faults += " length_mismatch 1";
    if (!faults.empty()) {
      fail("verdict for " + head.burst.grant.text() + ":" + faults + "; expected " +
           us_status_name(expected.status) + " at edge " + std::to_string(expected.edge) + " (check edge " +
           std::to_string(expected.check_edge) + ", u0 " + std::to_string(expected.plan.u0) + ", I " +
           std::to_string(expected.issue_bit) + ")");
    }
    scheduler_.commit(expected);
    last_verdict_edge_ = int64_t(edge);
    if (expected.status == UsStatus::kIssued) {
      ++stats_.issued;
      Burst burst;
      burst.ordinal = issued_++;
      burst.expected = head.burst;
      burst.verdict = expected;
      const uint64_t bytes = (expected.plan.bits + 7) / 8;
      burst.seen.append_bytes(std::vector<uint8_t>(bytes, 0).data(), bytes);
      burst.window_end_edge = uint64_t(scheduler_.window_end(expected.plan));
      const int64_t frame_start = expected.plan.u0 + int64_t(expected.plan.header_bits()) -
                                  int64_t(kUsWordBits) * expected.plan.grant.start;
      if (expected.plan.u0 < frame_start) ++stats_.start_ref_before_frame;
      for (unsigned k = 0; k < head.burst.allocations.size(); ++k) {
        const UsAllocation& allocation = head.burst.allocations[k];
        requests_.push_back({burst.ordinal, k, allocation.tcont, xgem_budget(allocation, rules_)});
      }
      bursts_.push_back(std::move(burst));
    } else {
      ++stats_.rejected;
    }
    pending_.pop_front();
    return;
  }

  scheduler_.note_outcome();
  Burst* found = nullptr;
  for (Burst& candidate : bursts_) {
    if (!candidate.outcome_seen) {
      found = &candidate;
      break;
    }
  }
  if (!found) {
    fail(std::string("outcome ") + us_status_name(response.status) + " at edge " + std::to_string(edge) +
         " with no issued burst waiting for one");
    return;
  }
  found->outcome_seen = true;
  found->outcome = response.status;
  found->length_mismatch = response.length_mismatch;
  if (response.tag != found->verdict.plan.grant.tag) {
    fail("outcome tag " + std::to_string(response.tag) + " for " + found->verdict.plan.grant.text());
  }
  const bool early_abandon = found->at_loss && response.status == UsStatus::kAbandoned;
  if ((edge <= found->window_end_edge && !early_abandon) || !found->packet_done || edge <= found->tlast_edge) {
    fail(std::string("outcome ") + us_status_name(response.status) + " for " + found->verdict.plan.grant.text() +
         " at edge " + std::to_string(edge) + " before its window and its packet ended");
  }
}

// SDU requests: one per allocation of each issued burst, in order

void OnuUsEnv::take_request(const LineOutputs& out) {
  const OnuLink& link = out.link;
  if (out.inputs.s_sdu_tvalid && link.s_sdu_tready) source.taken(out.cycle);
  if (!(link.sdu_req_valid && out.inputs.sdu_req_ready)) return;
  const unsigned tcont = (link.sdu_req >> 18) & 0x1F;
  const uint32_t budget = link.sdu_req & 0x3FFFF;
  ++stats_.requests;
  source.request(out.cycle, tcont, budget);
  const size_t answer = source.answers().size() - 1;
  if (requests_.empty()) {
    fail("SDU request T-CONT " + std::to_string(tcont) + " budget " + std::to_string(budget) + " at edge " +
         std::to_string(out.cycle) + " with no allocation of an issued burst waiting");
    return;
  }
  const Request want = requests_.front();
  requests_.pop_front();
  if (tcont != want.tcont || budget != want.budget) {
    fail("SDU request T-CONT " + std::to_string(tcont) + " budget " + std::to_string(budget) + " at edge " +
         std::to_string(out.cycle) + ", expected T-CONT " + std::to_string(want.tcont) + " budget " +
         std::to_string(want.budget));
  }
  Burst* burst = find_burst(want.ordinal);
  if (burst) {
    if (burst->answers.size() != want.allocation) fail("SDU requests out of allocation order");
    burst->answers.push_back(answer);
  }
}

OnuUsEnv::Burst* OnuUsEnv::find_burst(uint64_t ordinal) {
  for (Burst& burst : bursts_) {
    if (burst.ordinal == ordinal) return &burst;
  }
  return nullptr;
}

void OnuUsEnv::take_payload(const LineOutputs& out) {
  const OnuLink& link = out.link;
  if (!(link.us_tvalid && link.us_tready)) return;
  Burst* burst = nullptr;
  for (Burst& candidate : bursts_) {
    if (!candidate.packet_done) {
      burst = &candidate;
      break;
    }
  }
  if (!burst) {
    fail("payload beat taken at edge " + std::to_string(out.cycle) + " with no issued packet outstanding");
    return;
  }
  const unsigned lanes = build_.lanes();
  for (unsigned j = 0; j < lanes; ++j) {
    if ((link.us_tkeep >> (lanes - 1 - j)) & 1) burst->packet.push_back({link.us_tdata[lanes - 1 - j], out.cycle});
  }
  const unsigned keep = link.us_tkeep & ((1u << lanes) - 1);
  const unsigned count = unsigned(__builtin_popcount(keep));
  if (keep != (((1u << count) - 1) << (lanes - count))) {
    fail("payload TKEEP " + hex(keep) + " at edge " + std::to_string(out.cycle) + " keeps no leading lanes");
  }
  if (link.us_tlast) {
    burst->packet_done = true;
    burst->tlast_edge = out.cycle;
  }
}

// line bits

void OnuUsEnv::check_transmit(const LineOutputs& out) {
  const UsTiming& timing = scheduler_.timing();
  if (!timing.takes_word(int64_t(out.cycle))) return;
  const unsigned width = build_.width;
  const int64_t base = timing.tau(int64_t(out.cycle));
  const int64_t top = base + int64_t(width) - 1;
  uint64_t en_expected = 0;
  uint64_t data_allowed = 0;
  uint64_t free = 0;  // windows cut by a loss
  for (Burst& burst : bursts_) {
    if (burst.window_done) continue;
    const UsBurstPlan& plan = burst.verdict.plan;
    if (plan.window_first() > top) break;
    if (plan.window_last() < base) continue;
    const uint64_t en_mask = span_mask(base, width, plan.window_first(), plan.window_last());
    const uint64_t data_mask = span_mask(base, width, plan.u0, plan.u1);
    if (burst.at_loss && out.cycle >= loss_edge_) {
      free |= en_mask;
    } else {
      en_expected |= en_mask;
      data_allowed |= data_mask;
    }
    if (data_mask) {
      const int64_t lo = std::max(base, plan.u0);
      const int64_t hi = std::min(top, plan.u1);
      const unsigned count = unsigned(hi - lo + 1);
      const uint64_t value = out.tx_data >> unsigned(top - hi);
      burst.seen.overwrite(uint64_t(lo - plan.u0), count == 64 ? value : value & ((uint64_t(1) << count) - 1),
                           count);
    }
    if (!(burst.at_loss && out.cycle >= loss_edge_) && ((out.tx_en ^ en_expected) & en_mask)) burst.en_faults = true;
  }
  if ((out.tx_en & ~free) != en_expected || (out.tx_data & ~(data_allowed | free)) != 0) {
    if (++tx_faults_ <= 10) {
      fail("transmit word at edge " + std::to_string(out.cycle) + " (upstream bits " + std::to_string(base) + " to " +
           std::to_string(top) + "): tx_en " + hex(out.tx_en) + " expected " + hex(en_expected) + ", tx_data " +
           hex(out.tx_data) + " outside the burst bits " + hex(out.tx_data & ~data_allowed));
    }
  }
}

// a burst that never reached the OLT, whose receiver drops the SDUs open
// across it
void OnuUsEnv::lost(const Burst& burst) {
  std::vector<const SduAnswer*> given;
  for (size_t index : burst.answers) given.push_back(&source.answers()[index]);
  olt.lost_burst(burst.expected.allocations, given);
}

void OnuUsEnv::finalize(Burst& burst) {
  burst.finalized = true;
  const UsBurstPlan& plan = burst.verdict.plan;
  const UsGrant& grant = plan.grant;
  const std::vector<UsAllocation>& allocations = burst.expected.allocations;
  ++stats_.bursts_checked;
  stats_.allocations += allocations.size();

  // the packet against the packet predictor
  if (burst.answers.size() != allocations.size()) {
    fail(std::to_string(burst.answers.size()) + " SDU requests for " + grant.text() + " of " +
         std::to_string(allocations.size()) + " allocations");
  }
  UsPacketInputs inputs;
  inputs.rules = rules_;
  inputs.allocations = allocations;
  for (size_t k = 0; k < allocations.size(); ++k) {
    inputs.answers.push_back(k < burst.answers.size() ? &source.answers()[burst.answers[k]] : nullptr);
  }
  inputs.onu_id = bench.config.onu_id;
  inputs.onu_id_valid = bench.config.onu_id_valid;
  inputs.ind = ind_;
  inputs.dying_gasp = dying_gasp_;
  inputs.ploam_fifo = &ploam_fifo_;
  inputs.default_ploam = banks_[burst.expected.pair_bank].message;
  bool predicted = burst.answers.size() == allocations.size();
  UsPacketPrediction prediction;
  if (predicted) {
    prediction = predict_packet(inputs);
    cover::onu_packet(inputs, ploam_tx_depth_);
    stats_.budget_cuts += prediction.budget_cuts;
    if (prediction.ploam_from_fifo) {
      ++stats_.ploams_fifo;
      if (!ploam_fifo_.empty()) ploam_fifo_.pop_front();
    }
    if (prediction.ploam_default) ++stats_.ploams_default;
    if (prediction.words.size() != grant.length) {
      fail("packet predictor gave " + std::to_string(prediction.words.size()) + " words for " + grant.text());
    }
  }
  for (const UsAllocation& allocation : allocations) stats_.dbrus += dbru_sent(allocation);
  if (burst.packet.size() != grant.length) {
    fail("packet of " + std::to_string(burst.packet.size()) + " words for " + grant.text());
  }
  if (predicted) {
    const size_t count = std::min(burst.packet.size(), prediction.words.size());
    for (size_t i = 0; i < count; ++i) {
      if (burst.packet[i].value != prediction.words[i]) {
        fail("packet word " + std::to_string(i) + " of " + grant.text() + " is " + hex(burst.packet[i].value) +
             ", expected " + hex(prediction.words[i]));
        break;
      }
    }
  }

  // the line bits against the burst built from the packet taken
  const UsPayloadResult payload = us_evaluate_payload(scheduler_.timing(), plan, burst.packet);
  const bool abandoned_at_loss = burst.at_loss && burst.outcome == UsStatus::kAbandoned;
  const UsStatus ended = abandoned_at_loss ? UsStatus::kAbandoned : payload.outcome;
  if (ended == UsStatus::kUnderrun || ended == UsStatus::kAbandoned) {
    std::vector<bool> counted(alloc_ids_, false);
    for (size_t k = 0; k < allocations.size(); ++k) {
      const unsigned tcont = allocations[k].tcont;
      if (tcont >= alloc_ids_) continue;
      if (!counted[tcont]) ++lost_bursts_[tcont];
      counted[tcont] = true;
      if (predicted && k < prediction.sdu_bytes.size()) {
        lost_bytes_[tcont] += prediction.sdu_bytes[k];
        stats_.lost_bytes += prediction.sdu_bytes[k];
      }
    }
  }
  if (abandoned_at_loss) {
    ++stats_.abandoned;
    lost(burst);
    return;
  }
  if (burst.outcome != payload.outcome) {
    fail(std::string("outcome ") + us_status_name(burst.outcome) + " for " + grant.text() + ", expected " +
         us_status_name(payload.outcome) + " (first zeroed word " + std::to_string(payload.first_zeroed) + ")");
  }
  if (burst.length_mismatch != (burst.packet.size() != grant.length)) {
    fail("length_mismatch " + std::to_string(burst.length_mismatch) + " for a packet of " +
         std::to_string(burst.packet.size()) + " words");
  }
  if (payload.outcome == UsStatus::kUnderrun) {
    ++stats_.underrun;
    if (!underrun_allowed_) {
      fail("UNDERRUN of " + grant.text() + ": word " + std::to_string(payload.first_zeroed) + " not in time by edge " +
           std::to_string(payload.latest_in_time_edge) + " (issued at edge " + std::to_string(burst.verdict.edge) +
           ")");
    }
  }
  if (burst.outcome == UsStatus::kSent) ++stats_.sent;
  if (burst.outcome == UsStatus::kAbandoned) ++stats_.abandoned;

  const BitString expected = us_burst_bitstring(plan, payload.sent);
  uint64_t first_bad = UINT64_MAX;
  for (uint64_t bit = 0; bit < plan.bits && first_bad == UINT64_MAX; bit += 64) {
    const unsigned count = unsigned(std::min<uint64_t>(64, plan.bits - bit));
    if (expected.bits(bit, count) == burst.seen.bits(bit, count)) continue;
    for (unsigned i = 0; i < count; ++i) {
      if (expected.bit(bit + i) != burst.seen.bit(bit + i)) {
        first_bad = bit + i;
        break;
      }
    }
  }
  if (first_bad != UINT64_MAX) {
    fail("tx_data of " + grant.text() + " differs from burst bit " + std::to_string(first_bad) + " (" +
         (first_bad < plan.header_bits() ? "preamble or delimiter" : "payload or parity") + ", u0 " +
         std::to_string(plan.u0) + ", " + std::to_string(plan.bits) + " bits)");
  }
  if (first_bad == UINT64_MAX && !burst.en_faults) ++stats_.bursts_exact;

  // the OLT's view of a sent burst
  const bool sent = burst.outcome == UsStatus::kSent && payload.outcome == UsStatus::kSent;
  if (sent) {
    const UsBurstRecord record = olt.burst(burst.seen, grant, plan.profile, allocations);
    ++stats_.bursts_received;
    for (const std::string& error : record.errors) {
      // a cut fragment leaves its SDU open, which the receiver reports
      if (!check_sdus_ && error.find("SDU") != std::string::npos) continue;
      fail("OLT: " + grant.text() + ": " + error);
    }
    if (predicted && record.ploam != allocations.front().ploamu) fail("OLT: PLOAMu presence in " + grant.text());
    for (const UsAllocationSeen& seen : record.allocations) {
      stats_.short_idle += seen.short_idle;
      for (const UsXgemSeen& frame : seen.frames) stats_.pad_frames += frame.header.pli % rules_.align != 0;
    }
    if (burst.expected.random_delay && record.ok()) {
      ++stats_.sn_bursts;
      const PloamMessage& message = banks_[burst.expected.pair_bank].message;
      if (record.ploam && prediction.ploam_default && record.ploam_message == message) {
        ++stats_.sn_messages;
      } else if (record.ploam && prediction.ploam_default) {
        fail("OLT: " + grant.text() + " carries a PLOAMu other than the default message of bank " +
             std::to_string(burst.expected.pair_bank));
      }
    }
    for (size_t index : burst.answers) {
      if (sent_answers_.size() <= index) sent_answers_.resize(index + 1, false);
      sent_answers_[index] = true;
    }
  } else {
    lost(burst);
  }
}

void OnuUsEnv::retire() {
  for (Burst& burst : bursts_) {
    if (!burst.finalized && burst.window_done && burst.packet_done && burst.outcome_seen) finalize(burst);
    if (!burst.finalized) break;
  }
  while (!bursts_.empty() && bursts_.front().finalized) bursts_.pop_front();
}

void OnuUsEnv::on_outputs(const LineOutputs& out) {
  if (h.line_reset() && (out.link.sdu_req_valid || out.link.s_sdu_tready)) {
    fail("sdu_req_valid or s_sdu_tready high at edge " + std::to_string(out.cycle) + " in a line reset");
  }
  if (h.line_reset() || !started_) return;
  const uint64_t edge = out.cycle;
  take_descriptor(out);
  take_request(out);
  take_payload(out);
  advance_head(out);
  if (out.link.rsp_valid) handle_response(out);
  if (!pending_.empty()) {
    Pending& head = pending_.front();
    const bool stale = loss_ && arrivals_[head.burst.frame].psync_edge < loss_edge_;
    if (!stale && head.edge_known && head.verdict.edge < edge && !head.missing_reported) {
      head.missing_reported = true;
      fail("no verdict at edge " + std::to_string(head.verdict.edge) + " for " + head.burst.grant.text() +
           ", expected " + us_status_name(head.verdict.status));
    }
  }
  check_transmit(out);
  for (Burst& burst : bursts_) {
    if (!burst.window_done && burst.window_end_edge < edge) burst.window_done = true;
  }
  retire();
}

// Through a snapshot: the bandwidth map counters against the bench's model,
// whose maps have all been taken by now, and TCONT_LOST and
// TCONT_LOST_BYTES against the bursts that ended UNDERRUN or ABANDONED since
// the line reset.
void OnuUsEnv::check_lost() {
  bench.write(xgtc_reg(HBL_XGTC_SNAPSHOT_OFFSET), HBL_XGTC_SNAPSHOT_TAKE_MASK);
  const std::array<uint64_t, 21> model = counter_registers(bench.predictor.totals());
  static const char* const names[] = {"ALLOC_CORRECTED", "ALLOC_FAILS", "ALLOC_MATCHED", "CHAIN_ORPHANS",
                                      "FWI", "BURSTS_DROPPED", "ALLOCS_DROPPED"};
  for (unsigned i = 0; i < 7; ++i) {
    const uint32_t offset = HBL_XGTC_ALLOC_CORRECTED_OFFSET + 4 * i;
    const uint32_t value = bench.read(xgtc_reg(offset));
    const uint64_t want = model[(offset - HBL_XGTC_FRAMES_ACCEPTED_OFFSET) / 4];
    if (value != uint32_t(want)) {
      fail(std::string("counter ") + names[i] + " reads " + std::to_string(value) + ", model " + std::to_string(want));
    }
  }
  for (unsigned a = 0; a < alloc_ids_; ++a) {
    const uint32_t bursts = bench.read(xgtc_reg(HBL_XGTC_TCONT_LOST_OFFSET(a)));
    if (bursts != uint32_t(lost_bursts_[a])) {
      fail("TCONT_LOST" + std::to_string(a) + " reads " + std::to_string(bursts) + ", model " +
           std::to_string(uint32_t(lost_bursts_[a])));
    }
    const uint32_t bytes = bench.read(xgtc_reg(HBL_XGTC_TCONT_LOST_BYTES_OFFSET(a)));
    if (bytes != uint32_t(lost_bytes_[a])) {
      fail("TCONT_LOST_BYTES" + std::to_string(a) + " reads " + std::to_string(bytes) + ", model " +
           std::to_string(uint32_t(lost_bytes_[a])));
    }
  }
}

void OnuUsEnv::finish() {
  // the descriptor scoreboard and the drops that the model cannot place
  bench.predict_now();
  bench.grants.finish(0);
  for (const std::string& error : bench.grants.errors()) fail(error);
  if (bench.predictor.bwmap_stats().ambiguous_drops) {
    fail("the stimulus let " + std::to_string(bench.predictor.bwmap_stats().ambiguous_drops) +
         " bursts of one map be dropped while the PHY takes grants");
  }

  if (!expected_.empty()) {
    fail(std::to_string(expected_.size()) + " expected descriptors never offered, first " +
         expected_.front().grant.text());
  }
  if (!pending_.empty()) fail(std::to_string(pending_.size()) + " descriptors without a verdict");
  if (!bursts_.empty()) {
    const Burst& burst = bursts_.front();
    fail(std::to_string(bursts_.size()) + " issued bursts unfinished, first " + burst.verdict.plan.grant.text() +
         (burst.packet_done ? "" : ", packet without TLAST") + (burst.outcome_seen ? "" : ", no outcome"));
  }
  if (!requests_.empty()) fail(std::to_string(requests_.size()) + " allocations of issued bursts never requested");
  for (const SduAnswer& answer : source.answers()) {
    if (!answer.delivered && !answer.dropped) {
      fail("the answer to request " + std::to_string(answer.sequence) + " was not taken to its TLAST");
      break;
    }
  }

  // every SDU once and in order per T-CONT
  for (unsigned t = 0; t < kTconts && check_sdus_; ++t) {
    const std::vector<ReceivedSdu>& seen = olt.sdus(t);
    std::vector<bool> sent = sent_answers_;
    sent.resize(source.answers().size(), false);
    const std::vector<ReceivedSdu> want = source.expected(t, sent);
    stats_.sdus += seen.size();
    if (seen.size() != want.size()) {
      fail("T-CONT " + std::to_string(t) + ": the OLT rebuilt " + std::to_string(seen.size()) + " SDUs, expected " +
           std::to_string(want.size()));
    }
    for (size_t i = 0; i < std::min(seen.size(), want.size()); ++i) {
      if (seen[i].port_id != want[i].port_id || seen[i].bytes != want[i].bytes) {
        fail("T-CONT " + std::to_string(t) + ": SDU " + std::to_string(i) + " rebuilt with Port-ID " +
             hex(seen[i].port_id) + " and " + std::to_string(seen[i].bytes.size()) + " bytes differs");
        break;
      }
    }
    // with no burst lost the source's own record must agree
    if (stats_.sent == stats_.bursts_checked && !lost_any_) {
      const std::vector<Sdu>& given = source.completed(t);
      bool same = given.size() == seen.size();
      for (size_t i = 0; same && i < given.size(); ++i) {
        same = given[i].port_id == seen[i].port_id && given[i].bytes == seen[i].bytes;
      }
      if (!same) {
        fail("T-CONT " + std::to_string(t) + ": the source completed " + std::to_string(given.size()) +
             " SDUs and the OLT rebuilt " + std::to_string(seen.size()) + ", not the same");
      }
    }
  }
  check_lost();
}

// loss of signal

void OnuUsEnv::signal_loss(uint64_t words) {
  const uint64_t first = bench.serdes.words_since_start() + 2;
  bench.serdes.add_loss(first, words, Serdes::Loss::kSdLow);
  loss_ = true;
  loss_edge_ = uint64_t(start_cycle_) + first;
  loss_end_edge_ = loss_edge_ + words;
  lost_any_ = true;
  scheduler_.flush();
  for (Burst& burst : bursts_) {
    if (!burst.window_done) burst.at_loss = true;
  }
  ++epoch_;
  candidate_ = true;
}

// line reset

bool OnuUsEnv::in_burst() const {
  const int64_t now = scheduler_.timing().tau(int64_t(h.line_cycle()));
  for (const Burst& burst : bursts_) {
    if (burst.verdict.plan.u0 <= now && now <= burst.verdict.plan.u1) return true;
  }
  return false;
}

bool OnuUsEnv::mid_answer() const {
  const auto& answers = source.answers();
  for (size_t i = answers.size(); i-- > 0 && i + 16 > answers.size();) {
    if (answers[i].first_offered != 0 && !answers[i].delivered && !answers[i].dropped) return true;
  }
  return false;
}

uint64_t OnuUsEnv::frame_position() const {
  return h.line_cycle() - (arrivals_.empty() ? 0 : arrivals_.back().psync_edge);
}

void OnuUsEnv::line_reset(unsigned cycles) {
  const OnuConfig written = bench.config;
  h.set_line_reset(true);
  bench.line_reset_models();
  source.line_reset();
  olt.drop_partial();
  lost_any_ = true;
  stats_.bursts_lost += bursts_.size();
  pending_.clear();
  bursts_.clear();
  requests_.clear();
  expected_.clear();
  ploam_fifo_.clear();
  scheduler_.reset();
  last_verdict_edge_ = -1;
  next_tag_ = 0;
  lost_bursts_.assign(alloc_ids_, 0);
  lost_bytes_.assign(alloc_ids_, 0);
  ++epoch_;
  candidate_ = true;
  slips_ = 0;
  last_slip_edge_ = -1;
  h.run_line_cycles(cycles);
  h.set_line_reset(false);

  // line-domain registers are back at reset
  config_ = UsConfig();
  config_.profile_count = build_.profiles;
  response_.clear(HBL_RESPONSE_TIME_RESET);
  eq_delay_.clear(0);
  ind_ = 0;
  banks_ = {};
  bank_in_force_ = 0;
  staged_delay_ = 0;
  sync_ = SyncConfig();
  h.run_line_cycles(16);
  h.run_pclk_cycles(16);
  bench.configure(written, next_sfc());
  write_config();
}

void OnuUsEnv::write_config() {
  if (sync_set_) set_sync(sync_written_);
  if (profiles_set_) set_profiles(profiles_);
  if (profile_count_written_ != 0) set_profile_count(profile_count_written_);
  set_fec(fec_);
  set_timing(response_written_, eq_delay_written_);
  bench.write(HBL_LASER_CTRL_OFFSET, laser_written_);
  config_.lead = HBL_FIELD_GET(laser_written_, HBL_LASER_CTRL_LEAD);
  config_.lag = HBL_FIELD_GET(laser_written_, HBL_LASER_CTRL_LAG);
  set_issue_lead(issue_lead_written_);
  set_ind(ind_written_);
  if (default_set_) commit_pair(default_written_, default_delay_);
  if (config_enable_) enable();
}

void OnuUsEnv::report(const std::string& what) const {
  const OnuUsStats& s = stats_;
  std::printf("%s: %" PRIu64 " descriptors, %" PRIu64 " issued, %" PRIu64 " rejected; outcomes SENT %" PRIu64
              " UNDERRUN %" PRIu64 " ABANDONED %" PRIu64 "; %" PRIu64 " bursts checked, %" PRIu64 " exact, %" PRIu64
              " through the OLT receiver; %" PRIu64 " allocations, %" PRIu64 " DBRu, %" PRIu64 " SDU requests, %" PRIu64
              " SDUs rebuilt; PLOAMu %" PRIu64 " from the FIFO, %" PRIu64 " default; %" PRIu64
              " preambles before their frame start; %" PRIu64 " budget cuts; %" PRIu64 " FLUSHED, %" PRIu64
              " rejected after a loss, %" PRIu64 " bursts cut by a line reset; %" PRIu64 " SDU bytes lost\n",
              what.c_str(), s.descriptors, s.issued, s.rejected, s.sent, s.underrun, s.abandoned, s.bursts_checked,
              s.bursts_exact, s.bursts_received, s.allocations, s.dbrus, s.requests, s.sdus, s.ploams_fifo,
              s.ploams_default, s.start_ref_before_frame, s.budget_cuts, s.flushed, s.stale_rejected,
              s.bursts_lost, s.lost_bytes);
  std::printf("%s: %" PRIu64 " descriptors checked by the bench's scoreboard\n", what.c_str(), bench.grants.checked());
}

UsProfile onu_profile(Harness& h, unsigned repeats) {
  UsProfile profile;
  profile.preamble = h.random();
  profile.repeats = repeats;
  profile.delimiter = h.random();
  return profile;
}

std::vector<uint32_t> distinct(Harness& h, unsigned count, uint32_t bound, const std::vector<uint32_t>& avoid) {
  std::vector<uint32_t> values;
  while (values.size() < count) {
    const uint32_t value = uint32_t(h.random_below(bound));
    if (std::find(values.begin(), values.end(), value) != values.end()) continue;
    if (std::find(avoid.begin(), avoid.end(), value) != avoid.end()) continue;
    values.push_back(value);
  }
  return values;
}

void expect_at_least(Harness& h, const std::string& test, const std::string& what, uint64_t seen, uint64_t least) {
  if (seen < least) {
    h.fail(test + ": stimulus gave " + std::to_string(seen) + " " + what + ", expected at least " +
           std::to_string(least));
  }
}

}  // namespace onu
