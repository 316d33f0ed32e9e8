#include "us_env.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>

#include "cover_points.h"

namespace us {

namespace {

constexpr uint64_t kModelPonid = 0x2D2D2D2D2D2D2ull;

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

// cover points of a burst sent exactly: profile, short final codeword,
// frame span, and in XG-PON the line cycle of the strobe period that holds
// the first and the last bit
void cover_burst(const UsBuild& build, const UsTiming& timing, const UsBurstPlan& plan) {
  const UsGrant& grant = plan.grant;
  cover::hit("us.profile_" + std::to_string(grant.profile));
  if (grant.fec_on) {
    const unsigned final_words = grant.length % kUsCodewordWords;
    cover::hit(final_words == 0 ? std::string("us.fec_final_full") : "us.fec_final_" + std::to_string(final_words));
  }
  const uint64_t frame_bits = uint64_t(build.frame_words()) * kUsWordBits;
  if (uint64_t(grant.start) * kUsWordBits + plan.bits > frame_bits) cover::hit("us.frame_span");
  if (!build.xgspon) {
    const int64_t quarter = int64_t(build.width / build.ratio());
    const auto phase_of = [&](int64_t bit) {
      const int64_t cycle = bit >= 0 ? bit / quarter : -((-bit + quarter - 1) / quarter);
      return unsigned((cycle - int64_t(timing.strobe_phase())) & 3);
    };
    cover::hit("us.strobe_first_" + std::to_string(phase_of(plan.u0)));
    cover::hit("us.strobe_last_" + std::to_string(phase_of(plan.u1)));
  }
}

}  // namespace

UsEnv::UsEnv(Harness& harness) : h(harness), scheduler_(UsTiming(UsBuild())) {
  build_.xgspon = h.xgspon();
  build_.width = unsigned(h.width());
  build_.max_grants = h.max_grants();
  build_.max_eqd_frames = h.max_eqd_frames();
  build_.profiles = h.profiles();
  scheduler_ = UsScheduler(UsTiming(build_, 0));
  config_.profile_count = build_.profiles;
  for (auto& bank : banks_)
    for (auto& profile : bank) profile = UsProfile();
  h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) { on_rx(cycle, data, sd); };
  h.on_line_cycle = [this](uint64_t cycle, const AxiBeat* beat, bool slip) { on_cycle(cycle, beat, slip); };
  h.us_source = [this](uint64_t cycle, LineInputs& in) { on_inputs(cycle, in); };
  h.on_line_outputs = [this](const LineOutputs& out) { on_outputs(out); };
  chooser_ = [this](const UsGrant& grant) { return random_packet(grant, 0, 0, 0); };
  duty_words_.fill(build_.lanes());
}

UsEnv::~UsEnv() {
  h.rx_source = nullptr;
  h.on_line_cycle = nullptr;
  h.us_source = nullptr;
  h.on_line_outputs = nullptr;
}

void UsEnv::fail(const std::string& what) const {
  if (++faults_ <= 40) h.fail("us: " + what);
}

// line

void UsEnv::start_line(unsigned bit_offset, bool compat, uint64_t first_sfc, unsigned strobe_phase) {
  compat_ = compat;
  scheduler_.timing().set_strobe_phase(strobe_phase);
  strobe_on_ = true;
  write(kRegSyncCtrl, kSyncCtrlReset | (compat ? HBL_SYNC_CTRL_COMPAT_MASK : 0u));
  model_serdes_.reset();
  model_stream_.reset();
  model_errors_ = nullptr;
  source_ = std::make_unique<LineFrameSource>(h.width(), h.random(), bit_offset);
  source_->set_sfc(first_sfc & kFieldMask);
  begin_line(bit_offset, first_sfc);
}

void UsEnv::start_model_line(unsigned bit_offset, bool compat, uint64_t first_sfc, unsigned strobe_phase,
                             FrameErrorMaker errors) {
  compat_ = compat;
  scheduler_.timing().set_strobe_phase(strobe_phase);
  strobe_on_ = true;
  write(kRegSyncCtrl, kSyncCtrlReset | (compat ? HBL_SYNC_CTRL_COMPAT_MASK : 0u));
  source_.reset();
  model_serdes_.reset();
  model_errors_ = std::move(errors);
  model_stream_ = std::make_unique<LineStream>(h.random());
  model_serdes_ = std::make_unique<Serdes>(*model_stream_, h.width(), bit_offset, h.random());
  model_serdes_->start();
  begin_line(bit_offset, first_sfc);
}

void UsEnv::set_compat(bool compat) {
  if (sync_state_ != SyncState::kHunt || !signal_lost_)
    fail("stimulus: SYNC_CTRL.compat written outside a loss of signal in hunt");
  write(kRegSyncCtrl, kSyncCtrlReset | (compat ? HBL_SYNC_CTRL_COMPAT_MASK : 0u));
  if (!signal_lost_) fail("stimulus: the loss of signal ended before the SYNC_CTRL write completed");
  compat_ = compat;
}

void UsEnv::begin_line(unsigned bit_offset, uint64_t first_sfc) {
  first_sfc_ = first_sfc & kFieldMask;
  prefix_ = bit_offset;
  buffer_ = 0;
  buffered_ = 0;
  consumed_ = 0;
  next_frame_ = 0;
  slips_ = 0;
  slip_due_.clear();
  drop_due_ = 0;
  frames_.clear();
  sfc_base_ = first_sfc_;
  sfc_base_index_ = 0;
  broken_from_ = 0;
  broken_to_ = 0;
  signal_ = true;
  signal_lost_ = false;
  sync_state_ = SyncState::kHunt;
  sync_count_ = 0;
  ++epoch_;
  line_on_ = true;
}

void UsEnv::set_signal(bool present) { signal_ = present; }

const TxFrame& UsEnv::model_frame(uint64_t index) {
  if (!model_stream_) h.fatal("us: model_frame() without a model line");
  while (model_stream_->frames().size() <= index) {
    const uint64_t next = model_stream_->frames().size();
    FrameSpec spec;
    spec.sfc = (first_sfc_ + next) & kFieldMask;
    spec.ponid = kModelPonid;
    if (model_errors_) model_errors_(next, spec);
    if (spec.psync_flip != 0) fail("stimulus: PSync of model frame " + std::to_string(next) + " flipped");
    model_stream_->add_frame(spec);
  }
  return model_stream_->frames()[index];
}

void UsEnv::add_line_burst(uint64_t index, uint64_t bit, unsigned length) {
  if (!model_serdes_) h.fatal("us: add_line_burst() without a model line");
  if (bit < kPsbdBits || bit + length > kFrameBits) {
    fail("stimulus: line burst at bit " + std::to_string(bit) + " of frame " + std::to_string(index) +
         " reaches a PSync or PSBd");
    return;
  }
  const uint64_t line_bit = index * kFrameBits + bit;
  const uint64_t word = model_serdes_->word_of(line_bit);
  if (word <= model_serdes_->words_since_start()) {
    fail("stimulus: line burst at bit " + std::to_string(bit) + " of frame " + std::to_string(index) +
         " already sent");
    return;
  }
  model_serdes_->add_burst(word, model_serdes_->offset_of(line_bit), length);
}

// Words of the model line. Frames are generated a word ahead of the
// deserializer, so those sent so far are the only ones held.
uint64_t UsEnv::next_model_word() {
  const uint64_t end = (model_serdes_->words_since_start() + 2) * build_.width;
  while (model_stream_->bits().size() < end) model_frame(model_stream_->frames().size());
  return model_serdes_->next(h.line_cycle()).data;
}

void UsEnv::break_psync(unsigned frames) {
  if (model_serdes_) fail("stimulus: break_psync() on a model line");
  if (!source_) return;
  source_->break_psync(frames);
  broken_from_ = source_->frames_started();
  broken_to_ = broken_from_ + frames;
}

void UsEnv::set_line_sfc(uint64_t sfc) {
  if (model_serdes_) fail("stimulus: set_line_sfc() on a model line");
  if (!source_) return;
  source_->set_sfc(sfc);
  sfc_base_ = sfc & kFieldMask;
  sfc_base_index_ = source_->frames_started();
}

// synchronizer states as the frames arrive, with the default confirm and
// loss counts
void UsEnv::frame_arrived(FrameArrival& frame, uint64_t cycle) {
  frame.psync_broken = frame.index >= broken_from_ && frame.index < broken_to_;
  frame.in_sync = false;
  switch (sync_state_) {
    case SyncState::kSync:
      if (frame.psync_broken && ++sync_count_ >= kLossCount) {
        lose_sync(cycle);
        break;
      }
      if (!frame.psync_broken) sync_count_ = 0;
      frame.in_sync = true;
      break;
    case SyncState::kPresync:
      if (frame.psync_broken || signal_lost_) {
        sync_state_ = SyncState::kHunt;
      } else if (++sync_count_ >= kConfirmCount) {
        sync_state_ = SyncState::kSync;
        sync_count_ = 0;
        frame.in_sync = true;
      }
      break;
    case SyncState::kHunt:
      if (!frame.psync_broken && !signal_lost_) {
        sync_state_ = SyncState::kPresync;
        sync_count_ = 0;
      }
      break;
  }
  frame.epoch = epoch_;

  // SFC sequence between consecutive frames in sync
  if (frame.in_sync && !frame.sfc_failed && !frames_.empty() && &frames_.back() != &frame) {
    const FrameArrival& last = frames_.back();
    if (last.in_sync && !last.sfc_failed && last.epoch == frame.epoch && last.index + 1 == frame.index) {
      const uint64_t predicted = (last.sfc + 1) & kFieldMask;
      const uint64_t ahead = (frame.sfc - predicted) & kFieldMask;
      if (frame.sfc != predicted) cover::hit(ahead < (kFieldMask >> 1) ? "us.sfc_jump_forward" : "us.sfc_jump_backward");
      else if (frame.sfc == 0) cover::hit("us.sfc_wrap");
    }
  }
}

void UsEnv::lose_sync(uint64_t edge) {
  sync_state_ = SyncState::kHunt;
  sync_count_ = 0;
  expect_flush(edge, edge, false);
  ++epoch_;
}

void UsEnv::mark_at_loss(Burst& burst) const {
  burst.at_loss = true;
  burst.cut_from = flush_.first;
  burst.zero_from = flush_.zero_from;
  burst.en_forced = flush_.en_forced;
}

void UsEnv::expect_flush(uint64_t first, uint64_t last, bool en_forced) {
  flush_.active = true;
  flush_.first = first;
  flush_.zero_from = last == kNoEdge ? kNoEdge : last + kFlushEdges;
  flush_.en_forced = en_forced;
  flush_.flushed_seen = false;
  flush_.epoch = epoch_;
  scheduler_.flush();
  for (Pending& pending : pending_) {
    pending.flush_ok = true;
    if (pending.checked) pending.before_loss = pending.verdict;
  }
  for (Burst& burst : bursts_) {
    if (!burst.outcome_seen && burst.window_end_edge >= first) mark_at_loss(burst);
  }
}

void UsEnv::set_flush_last(uint64_t last) {
  flush_.zero_from = last + kFlushEdges;
  for (Burst& burst : bursts_) {
    if (burst.at_loss && burst.zero_from == kNoEdge) burst.zero_from = flush_.zero_from;
  }
}

void UsEnv::end_flush(uint64_t edge) {
  if (!flush_.active || flush_.zero_from == kNoEdge || edge < flush_.zero_from) return;
  for (const Pending& pending : pending_) {
    if (pending.flush_ok) return;
  }
  flush_.active = false;
}

void UsEnv::on_rx(uint64_t cycle, uint64_t& data, bool& sd) {
  if (!line_on_ || (!source_ && !model_serdes_)) {
    data = 0;
    sd = false;
    return;
  }
  const unsigned width = build_.width;
  auto refill = [&]() {
    const uint64_t word = source_ ? source_->next_word() : next_model_word();
    buffer_ |= static_cast<unsigned __int128>(word) << (128 - buffered_ - width);
    buffered_ += width;
  };
  // A slip moves the word boundary one bit later. The one that brings the
  // count to a multiple of W returns the latency to that of no slip, so the
  // last W - 1 bits of the previous word come again.
  while (!slip_due_.empty() && slip_due_.front() <= cycle) {
    slip_due_.pop_front();
    if ((slips_ - slip_due_.size()) % width != 0) {
      if (buffered_ == 0) refill();
      buffer_ <<= 1;
      --buffered_;
      ++consumed_;
    } else {
      const unsigned again = width - 1;
      buffer_ = (buffer_ >> again) |
                (static_cast<unsigned __int128>(last_rx_word_ & ((uint64_t(1) << again) - 1)) << (128 - again));
      buffered_ += again;
      consumed_ -= again;
    }
  }
  for (; drop_due_ > 0; --drop_due_) {
    if (buffered_ == 0) refill();
    buffer_ <<= 1;
    --buffered_;
    ++consumed_;
  }
  if (buffered_ < width) refill();
  data = uint64_t(buffer_ >> (128 - width));
  if (width < 64) data &= (uint64_t(1) << width) - 1;
  last_rx_word_ = data;
  buffer_ <<= width;
  buffered_ -= width;
  sd = signal_;
  if (!signal_ && !signal_lost_) {
    signal_lost_ = true;
    if (sync_state_ == SyncState::kSync) lose_sync(cycle);
    sync_state_ = SyncState::kHunt;
  } else if (signal_) {
    signal_lost_ = false;
  }

  uint64_t first = prefix_ + next_frame_ * kFrameBits;
  while (first < consumed_) first = prefix_ + ++next_frame_ * kFrameBits;
  if (first < consumed_ + width) {
    FrameArrival frame;
    frame.index = next_frame_;
    frame.sfc = (sfc_base_ + next_frame_ - sfc_base_index_) & kFieldMask;
    frame.psync_edge = cycle;
    frame.position = unsigned(first - consumed_);
    // the line bit of the PSync in the words of the deserializer before any
    // slip, which the slips applied modulo W give
    const uint64_t applied = slips_ - slip_due_.size();
    frame.arrival = int64_t(cycle) * width + int64_t(applied % width) + frame.position;
    if (model_stream_) {
      const FrameSpec& spec = model_frame(frame.index).spec;
      const HecResult sfc = hec_decode(hec_encode(spec.sfc) ^ spec.sfc_flip);
      frame.sfc_failed = !sfc.valid;
      if (sfc.valid) frame.sfc = sfc.field;
    }
    frame_arrived(frame, cycle);
    frames_.push_back(frame);
    ++next_frame_;
  }
  consumed_ += width;
}

void UsEnv::on_cycle(uint64_t cycle, const AxiBeat*, bool slip) {
  if (!slip) return;
  ++slips_;
  if (!compat_) fail("rx_slip pulsed in internal mode at edge " + std::to_string(cycle));
  slip_due_.push_back(cycle + 1 + h.random_below(16));
}

bool UsEnv::lock(uint64_t max_cycles) {
  const uint64_t limit = h.line_cycle() + max_cycles;
  while ((frames_.size() < 3 || !in_sync()) && h.line_cycle() < limit) h.run_line_cycles(256);
  h.run_line_cycles(64);
  const uint32_t status = read(kRegSyncStatus);
  const unsigned state = HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE);
  const unsigned offset = HBL_FIELD_GET(status, HBL_SYNC_STATUS_BIT_OFFSET);
  if (frames_.size() < 3 || state != HBL_SYNC_STATE_SYNC) {
    fail("no sync after " + std::to_string(frames_.size()) + " frames, SYNC_STATUS " + hex(status));
    return false;
  }
  const FrameArrival& frame = frames_.back();
  const unsigned expected = compat_ ? unsigned(slips_ % build_.width) : frame.position;
  if (offset != expected || (compat_ && frame.position != 0)) {
    fail("SYNC_STATUS.bit_offset " + std::to_string(offset) + ", expected " + std::to_string(expected) +
         " (frame at bit " + std::to_string(frame.position) + " of its word, " + std::to_string(slips_) + " slips)");
  }
  std::printf("us: locked in %s mode at frame %llu, bit offset %u, %llu slips\n",
              compat_ ? "compatibility" : "internal",
              static_cast<unsigned long long>(frame.index), offset, static_cast<unsigned long long>(slips_));
  write(kRegIrqStatus, HBL_IRQ_ALL);
  return true;
}

void UsEnv::reset_line(unsigned cycles) {
  active_ = false;
  line_on_ = false;
  strobe_on_ = false;
  h.set_line_reset(true);
  h.run_line_cycles(cycles);
  h.set_line_reset(false);
  to_send_.clear();
  driving_grant_ = false;
  pending_.clear();
  last_verdict_edge_ = -1;
  packets_.clear();
  tvalid_ = false;
  duty_words_.fill(build_.lanes());
  duty_violation_edge_ = -1;
  room_edge_ = 0;
  bursts_.clear();
  first_open_ = 0;
  model_issued_ = 0;
  issued_verdicts_seen_ = 0;
  last_window_last_ = INT64_MIN;
  last_u0_ = INT64_MIN;
  last_en_bit_ = false;
  en_rises_.clear();
  scheduler_.reset();
  flush_ = Flush();
  sync_state_ = SyncState::kHunt;
  signal_ = true;
  signal_lost_ = false;
  eq_delay_.clear(0);
  response_.clear(kResponseReset);
  config_ = UsConfig();
  config_.profile_count = build_.profiles;
  for (auto& bank : banks_)
    for (auto& profile : bank) profile = UsProfile();
  active_bank_ = 0;
  frames_.clear();
  source_.reset();
  model_serdes_.reset();
  model_stream_.reset();
  model_errors_ = nullptr;
  h.run_line_cycles(16);
  h.run_pclk_cycles(16);
  active_ = true;
}

void UsEnv::run_to_frame(uint64_t index, uint64_t after) {
  while (frames_.empty() || frames_.back().index < index) h.run_line_cycles(64);
  for (const FrameArrival& frame : frames_) {
    if (frame.index == index) {
      run_to_edge(frame.psync_edge + after);
      return;
    }
  }
}

void UsEnv::run_to_edge(uint64_t edge) {
  if (edge > h.line_cycle()) h.run_line_cycles(edge - h.line_cycle());
}

void UsEnv::wait_register_window() {
  for (;;) {
    if (frames_.empty()) {
      h.run_line_cycles(64);
      continue;
    }
    const uint64_t now = h.line_cycle();
    const uint64_t last = frames_.back().psync_edge;
    if (now >= last + 100 && now + 600 < last + frame_edges()) return;
    if (now < last + 100) {
      run_to_edge(last + 100);
    } else {
      const uint64_t index = frames_.back().index;
      while (frames_.back().index == index) h.run_line_cycles(64);
    }
  }
}

// registers

void UsEnv::write(uint32_t address, uint32_t value) {
  if (h.apb_write(address, value)) fail("write of " + hex(value) + " to " + hex(address) + " ended with PSLVERR");
}

uint32_t UsEnv::read(uint32_t address) {
  uint32_t value = 0;
  if (h.apb_read(address, value)) fail("read of " + hex(address) + " ended with PSLVERR");
  return value;
}

void UsEnv::set_enable(bool enable) {
  if (enable) {
    config_.enable = true;
    write(kRegUsCtrl, HBL_US_CTRL_ENABLE_MASK);
    return;
  }
  const bool was_enabled = config_.enable;
  if (was_enabled) expect_flush(h.line_cycle(), kNoEdge);
  write(kRegUsCtrl, 0);
  config_.enable = false;
  if (was_enabled) set_flush_last(h.line_cycle());
  scheduler_.flush();
}

void UsEnv::set_eq_delay(uint32_t value) {
  if (us_eq_delay_stored(build_, value) != eq_delay_.latest() && !(pending_.empty() && bursts_.empty())) {
    cover::hit("us.eqd_change_pending");
  }
  UsRegisterWrite record;
  record.start_edge = h.line_cycle();
  write(kRegEqDelay, value);
  record.done_edge = h.line_cycle();
  record.value = us_eq_delay_stored(build_, value);
  eq_delay_.write(record);
}

void UsEnv::set_response_time(uint32_t value) {
  UsRegisterWrite record;
  record.start_edge = h.line_cycle();
  write(kRegResponseTime, value);
  record.done_edge = h.line_cycle();
  record.value = us_response_stored(value);
  response_.write(record);
}

void UsEnv::set_laser(unsigned lead, unsigned lag) {
  const uint32_t value = (HBL_FIELD_SET(HBL_LASER_CTRL_LEAD, lead) & HBL_LASER_CTRL_LEAD_MASK) |
                         (HBL_FIELD_SET(HBL_LASER_CTRL_LAG, lag) & HBL_LASER_CTRL_LAG_MASK);
  write(kRegLaserCtrl, value);
  config_.lead = HBL_FIELD_GET(value, HBL_LASER_CTRL_LEAD);
  config_.lag = HBL_FIELD_GET(value, HBL_LASER_CTRL_LAG);
}

void UsEnv::set_issue_lead(uint32_t value) {
  write(kRegIssueLead, value);
  config_.issue_lead = us_issue_lead_stored(value);
}

void UsEnv::set_profile_count(uint32_t value) {
  write(kRegProfileCount, value);
  config_.profile_count = us_profile_count_stored(build_, value);
}

void UsEnv::set_profiles(const std::vector<UsProfile>& profiles) {
  for (int round = 0; round < 2; ++round) {
    write_shadow_profiles(profiles);
    if (!commit_profiles()) fail("stimulus: profiles set while grants refer to the shadow bank");
  }
}

void UsEnv::use_active_bank() {
  for (unsigned p = 0; p < 8; ++p) config_.profiles[p] = banks_[active_bank_][p];
}

bool UsEnv::profiles_pending() const {
  if (!pending_.empty() && pending_.front().checked && pending_.front().bank != active_bank_) return true;
  for (const Burst& burst : bursts_) {
    if (!burst.outcome_seen && burst.bank != active_bank_) return true;
  }
  return false;
}

void UsEnv::write_shadow_profiles(const std::vector<UsProfile>& profiles) {
  const unsigned shadow = 1 - active_bank_;
  for (unsigned p = 0; p < build_.profiles && p < profiles.size(); ++p) {
    const uint32_t base = HBL_PROFILE_OFFSET(p);
    const uint32_t values[] = {uint32_t(profiles[p].preamble >> 32), uint32_t(profiles[p].preamble),
                               profiles[p].repeats & HBL_PROFILE_REPEATS_MASK, uint32_t(profiles[p].delimiter >> 32),
                               uint32_t(profiles[p].delimiter)};
    for (unsigned r = 0; r < 5; ++r) {
      const bool pending_before = profiles_pending();
      write(base + 4 * r, values[r]);
      const bool pending_after = profiles_pending();
      if (pending_before != pending_after) {
        fail("stimulus: a shadow profile write while PROFILE_BANK.pending changes");
      } else if (pending_before) {
        continue;
      }
      UsProfile& stored = banks_[shadow][p];
      if (r == 0) stored.preamble = (stored.preamble & 0xFFFFFFFFull) | (uint64_t(values[r]) << 32);
      if (r == 1) stored.preamble = (stored.preamble & ~0xFFFFFFFFull) | values[r];
      if (r == 2) stored.repeats = values[r];
      if (r == 3) stored.delimiter = (stored.delimiter & 0xFFFFFFFFull) | (uint64_t(values[r]) << 32);
      if (r == 4) stored.delimiter = (stored.delimiter & ~0xFFFFFFFFull) | values[r];
    }
  }
}

// A grant checked during the commit's access may take either bank, so the
// check fails the stimulus. Pending is judged before and after the access.
// The commit applies from the end of its access, so when pending did not
// change the expected bank switches before PROFILE_BANK is read back, as
// grants are checked during that read. Otherwise the read decides, and a
// grant checked during it fails the stimulus too.
bool UsEnv::commit_profiles() {
  const bool pending_before = profiles_pending();
  commit_in_progress_ = true;
  write(kRegProfileBank, kProfileCommit);
  commit_in_progress_ = false;
  const bool pending_after = profiles_pending();
  const bool decided = pending_before == pending_after;
  bool switched = decided && !pending_before;
  if (switched) {
    active_bank_ ^= 1;
    use_active_bank();
  }
  commit_in_progress_ = !decided;
  const uint32_t bank = read(kRegProfileBank);
  commit_in_progress_ = false;
  if (!decided) {
    switched = HBL_FIELD_GET(bank, HBL_PROFILE_BANK_ACTIVE) != active_bank_;
    if (switched) active_bank_ ^= 1;
  } else if (HBL_FIELD_GET(bank, HBL_PROFILE_BANK_ACTIVE) != active_bank_) {
    fail("PROFILE_BANK.active " + std::to_string(HBL_FIELD_GET(bank, HBL_PROFILE_BANK_ACTIVE)) + " after a commit " +
         (switched ? "that applies" : "ignored while pending"));
  }
  use_active_bank();
  const bool pending_now = profiles_pending();
  if (pending_now == pending_after && bool(bank & HBL_PROFILE_BANK_PENDING_MASK) != pending_now) {
    fail("PROFILE_BANK.pending " + std::to_string(HBL_FIELD_GET(bank, HBL_PROFILE_BANK_PENDING)) +
         " after a commit, expected " +
         std::to_string(pending_now));
  }
  return switched;
}

UsFrameTiming UsEnv::frame_timing(const FrameArrival& frame) const {
  UsFrameTiming timing;
  timing.sfc = frame.sfc;
  timing.psync_edge = frame.psync_edge;
  timing.arrival = frame.arrival;
  bool ambiguous_response = false;
  bool ambiguous_eq_delay = false;
  timing.response = response_.value_at(frame.psync_edge, &ambiguous_response);
  timing.eq_delay = eq_delay_.value_at(frame.psync_edge, &ambiguous_eq_delay);
  if (ambiguous_response || ambiguous_eq_delay) {
    fail("stimulus: a timing register write is in the open window of frame " +
                                    std::to_string(frame.index));
  }
  return timing;
}

int64_t UsEnv::frame_start(const FrameArrival& frame) const {
  const UsFrameTiming timing = frame_timing(frame);
  return scheduler_.timing().frame_start(timing.arrival, timing.response, timing.eq_delay);
}

int64_t UsEnv::burst_start(const FrameArrival& frame, unsigned start) const {
  return frame_start(frame) + int64_t(kUsWordBits) * start;
}

int64_t UsEnv::burst_u0(const FrameArrival& frame, const UsGrant& grant) const {
  return us_burst_u0(grant, config_.profiles[grant.profile & 7], burst_start(frame, grant.start));
}

UsFrameTable UsEnv::table_at(uint64_t edge, bool settled, uint64_t epoch) const {
  UsFrameTable table(build_.table_frames());
  const uint64_t settle = settled ? kTableSettle : 0;
  for (const FrameArrival& frame : frames_) {
    if (!frame.in_sync || frame.epoch != epoch || frame.psync_edge + settle >= edge) continue;
    if (frame.sfc_failed) {
      table.add_discarded(frame.psync_edge);
    } else {
      table.add(frame_timing(frame));
    }
  }
  return table;
}

// grants

void UsEnv::submit(const UsGrant& grant, uint64_t not_before) {
  to_send_.emplace_back(grant, not_before);
  ++submitted_;
}

UsGrant UsEnv::make_grant(const FrameArrival& frame, unsigned start, unsigned length, unsigned profile,
                          bool fec_on) {
  UsGrant grant;
  grant.tag = next_tag();
  grant.sfc_low = unsigned(frame.sfc & 0xFF);
  grant.start = start;
  grant.length = length;
  grant.profile = profile;
  grant.fec_on = fec_on;
  grant.seed = h.random() & kSeedMask;
  return grant;
}

bool UsEnv::drain(uint64_t max_cycles) {
  const uint64_t limit = h.line_cycle() + max_cycles;
  while (!idle() && h.line_cycle() < limit) h.run_line_cycles(256);
  return idle();
}

PacketPlan UsEnv::random_packet(const UsGrant& grant, unsigned short_percent, unsigned long_percent,
                                unsigned stall_percent) {
  PacketPlan plan;
  const unsigned roll = unsigned(h.random_below(100));
  plan.words = grant.length;
  if (roll < short_percent && grant.length > 0) {
    plan.kind = PacketKind::kShort;
    plan.words = unsigned(h.random_below(grant.length));
  } else if (roll < short_percent + long_percent) {
    plan.kind = PacketKind::kLong;
    plan.words = grant.length + 1 + unsigned(h.random_below(9));
  } else if (roll < short_percent + long_percent + stall_percent && grant.length > 0) {
    plan.kind = PacketKind::kStalled;
    plan.stall_at = unsigned(h.random_below(grant.length));
    plan.stall_cycles = 1000 + unsigned(h.random_below(3000));
  }
  plan.empty_last_beat = plan.words % build_.lanes() == 0 && h.random_below(4) == 0;
  return plan;
}

// payload

void UsEnv::drive_payload(uint64_t cycle, LineInputs& in) {
  (void)cycle;
  if (tvalid_) return;  // held until accepted
  in.s_axis_tvalid = false;
  in.s_axis_tlast = false;
  in.s_axis_tkeep = 0;
  Packet* packet = packets_.empty() ? nullptr : &packets_.front();
  if (!packet) return;
  if (!packet->stalled && packet->plan.kind == PacketKind::kStalled && packet->next_word >= packet->plan.stall_at) {
    packet->stalled = true;
    packet->beats_left_stall = packet->plan.stall_cycles;
  }
  if (packet->beats_left_stall > 0) {
    --packet->beats_left_stall;
    return;
  }
  bool offer = true;
  if (duty_ == Duty::kRandom) {
    unsigned recent = 0;
    for (unsigned i = 1; i < duty_words_.size(); ++i) recent += duty_words_[(duty_at_ + i) % duty_words_.size()];
    offer = recent < 8 * build_.lanes() || h.random_below(8) < 5;
  } else if (duty_ == Duty::kBelow) {
    // also below the XG-PON line rate, which is a quarter of the XGS-PON one
    offer = h.random_below(6 * build_.ratio()) == 0;
  }
  if (!offer) return;

  const unsigned lanes = build_.lanes();
  const unsigned total = unsigned(packet->words.size());
  const unsigned left = total - packet->next_word;
  unsigned count = std::min(left, lanes);
  bool last = left <= lanes;
  if (left == lanes && packet->plan.empty_last_beat) last = false;
  if (left == 0) count = 0;
  for (unsigned j = 0; j < lanes; ++j) {
    const uint32_t value = j < count ? packet->words[packet->next_word + j] : uint32_t(h.random());
    in.s_axis_tdata[lanes - 1 - j] = value;
  }
  in.s_axis_tkeep = count == 0 ? 0 : ((1u << count) - 1) << (lanes - count);
  in.s_axis_tlast = last;
  in.s_axis_tvalid = true;
  tvalid_ = true;
}

void UsEnv::take_beat(const LineOutputs& out) {
  const LineInputs& in = out.inputs;
  tlast_this_edge_ = false;
  if (out.s_axis_tready) {
    duty_words_[duty_at_] = in.s_axis_tvalid ? unsigned(__builtin_popcount(in.s_axis_tkeep)) : 0;
    duty_at_ = (duty_at_ + 1) % duty_words_.size();
    unsigned window = 0;
    for (unsigned words : duty_words_) window += words;
    if (window < 8 * build_.lanes()) duty_violation_edge_ = int64_t(out.cycle);
  }
  if (!(in.s_axis_tvalid && out.s_axis_tready)) return;
  tvalid_ = false;
  if (packets_.empty()) {
    fail("beat accepted with no packet being sent");
    return;
  }
  Packet& packet = packets_.front();
  const unsigned lanes = build_.lanes();
  const unsigned count = unsigned(__builtin_popcount(in.s_axis_tkeep));
  Burst* burst = nullptr;
  for (Burst& candidate : bursts_) {
    if (candidate.ordinal == packet.ordinal) burst = &candidate;
  }
  for (unsigned j = 0; j < count; ++j) {
    if (burst) burst->packet.push_back({in.s_axis_tdata[lanes - 1 - j], out.cycle});
  }
  packet.next_word += count;
  if (in.s_axis_tlast) {
    last_tlast_edge_ = out.cycle;
    tlast_this_edge_ = true;
    if (burst) {
      burst->packet_done = true;
      burst->tlast_edge = out.cycle;
    }
    packets_.pop_front();
  }
}

void UsEnv::on_inputs(uint64_t cycle, LineInputs& in) {
  in.tx_strobe = strobe_on_ && !build_.xgspon && (cycle & 3) == scheduler_.timing().strobe_phase();
  if (!active_ || h.line_reset()) {
    in.grant_req_valid = false;
    in.s_axis_tvalid = false;
    in.s_axis_tlast = false;
    return;
  }
  if (!driving_grant_) {
    in.grant_req_valid = false;
    if (!to_send_.empty() && cycle >= to_send_.front().second) {
      in.grant_req = to_send_.front().first.pack();
      in.grant_req_valid = true;
      driving_grant_ = true;
    }
  }
  drive_payload(cycle, in);
}

// responses

void UsEnv::check_head(Pending& head, uint64_t check_edge) {
  head.verdict = scheduler_.check_at(head.grant, check_edge, table_at(check_edge, false, epoch_), config_);
  head.checked = true;
  head.bank = active_bank_;
  head.edge_known = head.verdict.status != UsStatus::kIssued;
  if (commit_in_progress_) {
    fail("stimulus: grant " + head.grant.text() + " checked at edge " + std::to_string(check_edge) +
         " during a profile commit");
  }
  if (head.flush_ok) {
    head.before_loss =
        scheduler_.check_at(head.grant, check_edge, table_at(check_edge, false, flush_.epoch), config_);
  }
  const UsVerdict settled =
      scheduler_.check_at(head.grant, check_edge, table_at(check_edge, true, epoch_), config_);
  if (settled.status != head.verdict.status || settled.plan.u0 != head.verdict.plan.u0) {
    ++stats_.ambiguous_checks;
    fail("stimulus: grant " + head.grant.text() + " checked at edge " + std::to_string(check_edge) + ", within " +
         std::to_string(kTableSettle) + " edges of a frame arrival that changes its verdict");
  }
}

// The check edge, the issue edge and the edge of a LATE verdict for a grant
// held past its deadline skip edges with an outcome on the port.
void UsEnv::advance_head(const LineOutputs& out) {
  if (pending_.empty()) return;
  Pending& head = pending_.front();
  const uint64_t edge = out.cycle;
  const bool outcome = out.grant_rsp_valid && !us_is_verdict(UsResponse::unpack(out.grant_rsp).status);
  if (!head.checked) {
    int64_t base = int64_t(head.accepted) + kCheckLatency;
    if (last_verdict_edge_ >= 0) base = std::max(base, last_verdict_edge_ + 1);
    if (int64_t(edge) < base || outcome) return;
    check_head(head, edge);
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

void UsEnv::handle_response(const LineOutputs& out) {
  const UsResponse response = UsResponse::unpack(out.grant_rsp);
  const uint64_t edge = out.cycle;
  if (us_is_verdict(response.status)) {
    ++stats_.verdicts;
    if (unsigned(response.status) > unsigned(UsStatus::kFlushed)) {
      fail("grant_rsp status " + std::to_string(unsigned(response.status)) + " is not defined");
    }
    if (pending_.empty()) {
      fail("verdict " + std::string(us_status_name(response.status)) + " tag " + std::to_string(response.tag) +
           " at edge " + std::to_string(edge) + " with no grant waiting for one");
      return;
    }
    Pending& head = pending_.front();
    std::string faults;
    if (response.status == UsStatus::kFlushed) {
      if (!head.flush_ok) faults += " with no flush in progress";
      if (response.tag != head.grant.tag) faults += " tag " + std::to_string(response.tag);
      if (response.length_mismatch) faults += " length_mismatch 1";
      if (!faults.empty()) {
        fail("FLUSHED verdict at edge " + std::to_string(edge) + " for " + head.grant.text() + ":" + faults);
      } else {
        cover::hit(std::string("us.verdict_FLUSHED_fec_") + (head.grant.fec_on ? "on" : "off"));
      }
      verdict_log_.push_back({head.grant, edge, response.status});
      ++stats_.flushed;
      ++stats_.rejected[unsigned(UsStatus::kFlushed)];
      flush_.flushed_seen = true;
      last_verdict_edge_ = int64_t(edge);
      pending_.pop_front();
      return;
    }
    if (!head.checked) {
      faults += " before its check edge";
      check_head(head, edge);
    }
    // in a flush the check may have seen the table from before the loss,
    // and the issue edge is not defined
    if (head.flush_ok && flush_.flushed_seen) faults += " after a FLUSHED verdict of the same flush";
    if (head.flush_ok && response.status != head.verdict.status && response.status == head.before_loss.status) {
      head.verdict = head.before_loss;
    }
    const UsVerdict& expected = head.verdict;
    if (response.tag != head.grant.tag) faults += " tag " + std::to_string(response.tag);
    if (response.status != expected.status) faults += std::string(" status ") + us_status_name(response.status);
    if (head.flush_ok) {
    } else if (!head.edge_known) {
      faults += " edge " + std::to_string(edge) + " before the issue conditions hold";
    } else if (edge != expected.edge) {
      faults += " edge " + std::to_string(edge);
    }
    if (response.length_mismatch) faults += " length_mismatch 1";
    if (!faults.empty()) {
      fail("verdict for " + head.grant.text() + " (accepted at " + std::to_string(head.accepted) + "):" + faults +
           "; expected " + us_status_name(expected.status) + " at edge " + std::to_string(expected.edge) +
           " (check edge " + std::to_string(expected.check_edge) + ", I " + std::to_string(expected.issue_bit) +
           ", tau(c) " + std::to_string(scheduler_.timing().tau(int64_t(expected.check_edge))) + ", u0 " +
           std::to_string(expected.plan.u0) + "; " + std::to_string(scheduler_.open_windows(expected.edge)) +
           " windows open at the expected edge, " + std::to_string(scheduler_.open_windows(edge)) + " at this one, " +
           std::to_string(scheduler_.awaiting_outcome()) + " outcomes due)");
    }
    if (faults.empty()) {
      cover::hit(std::string("us.verdict_") + us_status_name(response.status) + "_fec_" +
                 (head.grant.fec_on ? "on" : "off"));
    }
    verdict_log_.push_back({head.grant, edge, response.status});
    scheduler_.commit(expected);
    if (expected.status == UsStatus::kIssued) {
      ++stats_.issued;
      stats_.start_ref_issued += head.grant.start_ref;
      if (expected.plan.window_first() <= last_window_last_ || expected.plan.u0 < last_u0_) {
        fail("model issued overlapping or reordered bursts");
      }
      last_window_last_ = expected.plan.window_last();
      last_u0_ = expected.plan.u0;
      Burst burst;
      burst.ordinal = model_issued_++;
      burst.verdict = expected;
      burst.seen.append_bytes(std::vector<uint8_t>((expected.plan.bits + 7) / 8, 0).data(),
                              (expected.plan.bits + 7) / 8);
      burst.window_end_edge = uint64_t(scheduler_.window_end(expected.plan));
      burst.bank = head.bank;
      if (head.grant.start_ref) {
        const UsFrameTable table = table_at(expected.check_edge, false, epoch_);
        if (const UsFrameTiming* frame = table.find(head.grant.sfc_low)) {
          burst.frame_start = scheduler_.timing().frame_start(frame->arrival, frame->response, frame->eq_delay);
        }
      }
      if (head.flush_ok && flush_.active) mark_at_loss(burst);
      bursts_.push_back(std::move(burst));
    } else {
      ++stats_.rejected[unsigned(expected.status)];
    }
    if (response.status == UsStatus::kIssued) {
      Packet packet;
      packet.ordinal = issued_verdicts_seen_++;
      packet.grant = head.grant;
      packet.plan = chooser_(head.grant);
      packet.words.resize(packet.plan.words);
      for (uint32_t& word : packet.words) word = uint32_t(h.random());
      packets_.push_back(std::move(packet));
    }
    last_verdict_edge_ = int64_t(edge);
    pending_.pop_front();
    return;
  }

  ++stats_.outcomes;
  scheduler_.note_outcome();
  outcome_log_.push_back({response.tag, edge, response.status, response.length_mismatch});
  Burst* found = nullptr;
  for (Burst& candidate : bursts_) {
    if (!candidate.outcome_seen) {
      found = &candidate;
      break;
    }
  }
  if (!found) {
    fail("outcome " + std::string(us_status_name(response.status)) + " tag " + std::to_string(response.tag) +
         " at edge " + std::to_string(edge) + " with no issued grant waiting for one");
    return;
  }
  Burst& burst = *found;
  burst.outcome_seen = true;
  const UsGrant& grant = burst.verdict.plan.grant;
  std::string faults;
  // an ABANDONED outcome before the window ends cuts what is left of it
  const bool early_abandon = response.status == UsStatus::kAbandoned && burst.at_loss && !burst.window_done;
  if (early_abandon && burst.cut_edge == kNoEdge) {
    burst.cut_edge = edge;
    ++stats_.bursts_cut;
  }
  if (!early_abandon && (!burst.window_done || edge <= burst.window_end_edge)) {
    faults += " given at edge " + std::to_string(edge) + ", before the window ends at edge " +
              std::to_string(burst.window_end_edge);
  }
  if (!burst.packet_done || edge <= burst.tlast_edge) faults += " given before the packet's TLAST was taken";
  const bool mismatch = burst.packet.size() != grant.length;
  if (response.tag != grant.tag) faults += " tag " + std::to_string(response.tag);
  const UsStatus outcome = burst.cut_edge != kNoEdge ? UsStatus::kAbandoned : burst.payload.outcome;
  if (burst.window_done && response.status != outcome) {
    faults += std::string(" status ") + us_status_name(response.status) + ", expected " + us_status_name(outcome) +
              (burst.cut_edge != kNoEdge ? " (tx_en cut at edge " + std::to_string(burst.cut_edge) + ")"
                                         : " (first zeroed word " + std::to_string(burst.payload.first_zeroed) + ")");
  }
  if (burst.packet_done && response.length_mismatch != mismatch) {
    faults += " length_mismatch " + std::to_string(response.length_mismatch) + " for a packet of " +
              std::to_string(burst.packet.size()) + " words";
  }
  if (!faults.empty()) fail("outcome for " + grant.text() + ":" + faults);
  else cover::hit(std::string("us.outcome_") + us_status_name(response.status));
  if (response.status == UsStatus::kSent) ++stats_.sent;
  if (response.status == UsStatus::kUnderrun) ++stats_.underrun;
  if (response.status == UsStatus::kAbandoned) ++stats_.abandoned;
  if (response.length_mismatch) ++stats_.mismatched;
}

void UsEnv::retire_bursts() {
  while (!bursts_.empty() && bursts_.front().window_done && bursts_.front().outcome_seen) {
    bursts_.pop_front();
    if (first_open_ > 0) --first_open_;
  }
}

// transmit words

void UsEnv::finalize_window(Burst& burst) {
  burst.window_done = true;
  const UsBurstPlan& plan = burst.verdict.plan;
  burst.payload = us_evaluate_payload(scheduler_.timing(), plan, burst.packet);
  const bool cut = burst.cut_edge != kNoEdge;
  if (expect_no_underrun_ && !cut && burst.payload.outcome == UsStatus::kUnderrun &&
      duty_violation_edge_ < int64_t(burst.verdict.edge)) {
    fail("UNDERRUN of " + plan.grant.text() + " with a source within the minimum duty: word " +
         std::to_string(burst.payload.first_zeroed) + " not taken by edge " +
         std::to_string(burst.payload.latest_in_time_edge) + " (issued at edge " + std::to_string(burst.verdict.edge) +
         ")");
  }
  const BitString expected = us_burst_bitstring(plan, burst.payload.sent);
  uint64_t compared = plan.bits;
  if (cut) {
    const int64_t cut_bit = scheduler_.timing().tau(int64_t(burst.cut_edge)) - plan.u0;
    compared = uint64_t(std::clamp<int64_t>(cut_bit, 0, int64_t(plan.bits)));
  }
  uint64_t first_bad = UINT64_MAX;
  for (uint64_t bit = 0; bit < compared && first_bad == UINT64_MAX; bit += 64) {
    const unsigned count = unsigned(std::min<uint64_t>(64, compared - bit));
    if (expected.bits(bit, count) != burst.seen.bits(bit, count)) {
      for (unsigned i = 0; i < count; ++i) {
        if (expected.bit(bit + i) != burst.seen.bit(bit + i)) {
          first_bad = bit + i;
          break;
        }
      }
    }
  }
  ++stats_.bursts_checked;
  stats_.words_checked += plan.grant.length;
  if (first_bad != UINT64_MAX) {
    burst.data_faults = true;
    std::string where = first_bad < plan.header_bits() ? "preamble or delimiter" : "payload or parity";
    if (++tx_faults_ <= 10) {
      fail("tx_data of " + plan.grant.text() + " differs from burst bit " + std::to_string(first_bad) + " (" + where +
           ", upstream bit " + std::to_string(plan.u0 + int64_t(first_bad)) + ", u0 " + std::to_string(plan.u0) +
           ", " + std::to_string(plan.bits) + " bits, first zeroed word " +
           std::to_string(burst.payload.first_zeroed) + ")");
    }
  }
  if (burst.en_faults && !cut) {
    const int64_t expected_rise = plan.window_first();
    int64_t shift = INT64_MAX;
    for (const int64_t rise : en_rises_) {
      if (std::llabs(rise - expected_rise) < std::llabs(shift)) shift = rise - expected_rise;
    }
    if (std::llabs(shift) <= 1024) {
      const int64_t nearest = expected_rise + shift;
      ++rise_shifts_[shift];
      if (++rise_reports_ <= 10) {
        fail("tx_en of " + plan.grant.text() + " rose at upstream bit " + std::to_string(nearest) +
             ", the model's u0 - lead is " + std::to_string(expected_rise) + " (" +
             std::to_string(std::llabs(shift)) + " bits " + (shift < 0 ? "early" : "late") + ")");
      }
    }
  }
  if (!burst.data_faults && !burst.en_faults && !cut) {
    ++stats_.bursts_exact;
    if (plan.grant.start_ref) {
      ++stats_.start_ref_exact;
      stats_.start_ref_before_frame += plan.u0 < burst.frame_start;
    }
    cover_burst(build_, scheduler_.timing(), plan);
  }
  if (dump_ && !cut) dump_burst(burst);
}

// windows whose last word was taken at an earlier edge
void UsEnv::close_windows(uint64_t edge) {
  for (size_t i = first_open_; i < bursts_.size(); ++i) {
    Burst& burst = bursts_[i];
    if (burst.window_end_edge >= edge) break;
    if (!burst.window_done) finalize_window(burst);
    if (i == first_open_) ++first_open_;
  }
}

void UsEnv::dump_burst(const Burst& burst) {
  const UsBurstPlan& plan = burst.verdict.plan;
  const uint64_t header = plan.header_bits();
  const uint64_t section = plan.bits - header;
  const std::vector<uint8_t> key = us_keystream(plan.grant.seed, section);
  std::string text;
  text.reserve(section / 4 + 8);
  static const char digits[] = "0123456789abcdef";
  for (uint64_t byte = 0; byte < section / 8; ++byte) {
    unsigned value = 0;
    for (unsigned b = 0; b < 8; ++b) {
      const uint64_t n = byte * 8 + b;
      value = (value << 1) | unsigned(burst.seen.bit(header + n) ^ key[n]);
    }
    text += digits[value >> 4];
    text += digits[value & 15];
  }
  std::fprintf(dump_, "B %015" PRIx64 " %d %u %s\n", plan.grant.seed, int(plan.grant.fec_on), plan.grant.length,
               text.c_str());
}

void UsEnv::check_transmit(const LineOutputs& out) {
  const UsTiming& timing = scheduler_.timing();
  if (!timing.takes_word(int64_t(out.cycle))) return;
  const unsigned width = build_.width;
  const int64_t base = timing.tau(int64_t(out.cycle));
  const int64_t top = base + int64_t(width) - 1;

  // rising edges of tx_en, for the report of a window out of place
  const uint64_t en = width == 64 ? out.tx_en : out.tx_en & ((uint64_t(1) << width) - 1);
  uint64_t rises = en & ~((en >> 1) | (last_en_bit_ ? uint64_t(1) << (width - 1) : 0));
  for (unsigned i = 0; rises != 0 && i < width; ++i) {
    const uint64_t mask = uint64_t(1) << (width - 1 - i);
    if (rises & mask) en_rises_.push_back(base + int64_t(i));
    rises &= ~mask;
  }
  while (en_rises_.size() > 64) en_rises_.pop_front();
  last_en_bit_ = (en & 1) != 0;

  uint64_t en_expected = 0;
  uint64_t data_allowed = 0;
  unsigned bursts_shown = 0;
  for (size_t i = first_open_; i < bursts_.size(); ++i) {
    Burst& burst = bursts_[i];
    const UsBurstPlan& plan = burst.verdict.plan;
    if (plan.window_first() > top) break;
    if (plan.window_last() < base) {
      if (!burst.window_done) finalize_window(burst);
      if (i == first_open_) ++first_open_;
      continue;
    }
    const uint64_t en_mask = span_mask(base, width, plan.window_first(), plan.window_last());
    const uint64_t data_mask = span_mask(base, width, plan.u0, plan.u1);
    // a burst open at a loss goes on whole words until it is cut, then
    // stays 0; with tx_en forced its bits may go on up to X + 48
    if (burst.at_loss && out.cycle >= burst.cut_from) {
      const bool shown = (out.tx_en & en_mask) == en_mask;
      if (burst.cut_edge == kNoEdge && (!shown || out.cycle >= burst.zero_from || burst.en_forced)) {
        burst.cut_edge = out.cycle;
        ++stats_.bursts_cut;
      }
      if (burst.cut_edge != kNoEdge) {
        if (burst.en_forced && out.cycle < burst.zero_from) data_allowed |= data_mask;
        continue;
      }
    }
    en_expected |= en_mask;
    data_allowed |= data_mask;
    bursts_shown += en_mask != 0;
    if (data_mask) {
      const int64_t lo = std::max(base, plan.u0);
      const int64_t hi = std::min(top, plan.u1);
      const unsigned count = unsigned(hi - lo + 1);
      const uint64_t value = out.tx_data >> unsigned(top - hi);
      burst.seen.overwrite(uint64_t(lo - plan.u0), count == 64 ? value : value & ((uint64_t(1) << count) - 1),
                           count);
    }
    if ((out.tx_en ^ en_expected) & en_mask) burst.en_faults = true;
  }
  if (out.tx_en != en_expected || (out.tx_data & ~data_allowed) != 0) {
    if (++tx_faults_ <= 10) {
      fail("transmit word at edge " + std::to_string(out.cycle) + " (upstream bits " + std::to_string(base) + " to " +
           std::to_string(top) + "): tx_en " + hex(out.tx_en) + " expected " + hex(en_expected) + ", tx_data " +
           hex(out.tx_data) + " outside the burst bits " + hex(out.tx_data & ~data_allowed));
    }
  } else if (bursts_shown >= 2) {
    cover::hit("us.two_bursts_one_word");
  }
}

void UsEnv::on_outputs(const LineOutputs& out) {
  if (!active_ || h.line_reset()) return;
  const uint64_t edge = out.cycle;
  const bool verdict_now = out.grant_rsp_valid && us_is_verdict(UsResponse::unpack(out.grant_rsp).status);

  // queue room: grants accepted and without a verdict before this edge
  const size_t depth = build_.queue_depth();
  const bool full = pending_.size() >= depth;
  if (out.grant_req_ready && full && !verdict_now) {
    fail("grant_req_ready high with the queue full at edge " + std::to_string(edge));
  }
  const bool to_flush =
      std::any_of(pending_.begin(), pending_.end(), [](const Pending& pending) { return pending.flush_ok; });
  if (flush_.active && to_flush && edge >= flush_.zero_from && out.grant_req_ready) {
    fail("grant_req_ready high at edge " + std::to_string(edge) + " in a flush with " +
         std::to_string(pending_.size()) + " grants to be FLUSHED");
  }
  if (ready_exact_ && config_.enable && !flush_.active && !full && edge >= room_edge_ + 2 && !out.grant_req_ready) {
    fail("grant_req_ready low with " + std::to_string(pending_.size()) + " grants waiting for a verdict at edge " +
         std::to_string(edge));
  }
  if (full && !out.grant_req_ready) ++ready_low_full_;
  if (full && verdict_now) room_edge_ = edge;
  if (out.grant_req_ready && !config_.enable) fail("grant_req_ready high with US_CTRL.enable 0");

  take_beat(out);

  if (out.inputs.grant_req_valid && out.grant_req_ready) {
    Pending pending;
    pending.grant = UsGrant::unpack(out.inputs.grant_req);
    pending.accepted = edge;
    pending.flush_ok = flush_.active && edge < flush_.zero_from;
    pending_.push_back(pending);
    ++stats_.accepted;
    stats_.start_ref_accepted += pending.grant.start_ref;
    if (!to_send_.empty()) to_send_.pop_front();
    driving_grant_ = false;
  }

  close_windows(edge);
  advance_head(out);
  if (out.grant_rsp_valid) handle_response(out);
  if (!pending_.empty()) {
    Pending& head = pending_.front();
    if (head.edge_known && !head.flush_ok && head.verdict.edge <= edge && !head.missing_reported) {
      head.missing_reported = true;
      fail("no verdict at edge " + std::to_string(head.verdict.edge) + " for " + head.grant.text() + ", expected " +
           us_status_name(head.verdict.status));
    }
  }

  if (out.s_axis_tready && packets_.empty() && !tlast_this_edge_) {
    fail("s_axis_tready high at edge " + std::to_string(edge) +
         " with no issued packet outstanding (last TLAST taken at edge " + std::to_string(last_tlast_edge_) + ")");
  }

  check_transmit(out);
  retire_bursts();
  end_flush(edge);
}

void UsEnv::finish() {
  drain(uint64_t(kFrameBits / build_.width) * (build_.max_eqd_frames + 3));
  if (!to_send_.empty()) fail(std::to_string(to_send_.size()) + " grants never accepted");
  if (!pending_.empty()) {
    fail(std::to_string(pending_.size()) + " accepted grants without a verdict, first " +
         pending_.front().grant.text());
  }
  if (!bursts_.empty()) {
    fail(std::to_string(bursts_.size()) + " issued grants without an outcome, first " +
         bursts_.front().verdict.plan.grant.text());
  }
  if (!packets_.empty()) fail(std::to_string(packets_.size()) + " packets not taken to TLAST");
}

void UsEnv::report(const std::string& name) const {
  const UsStats& s = stats_;
  std::printf(
      "%s: %" PRIu64 " grants, %" PRIu64 " issued, rejected LATE %" PRIu64 " OVERLAP %" PRIu64 " BAD_FRAME %" PRIu64
      " BAD_PROFILE %" PRIu64 "; outcomes SENT %" PRIu64 " UNDERRUN %" PRIu64 " length_mismatch %" PRIu64
      "; %" PRIu64 " bursts checked, %" PRIu64 " with first bit and both tx_en edges exact, %" PRIu64
      " payload words\n",
      name.c_str(), s.accepted, s.issued, s.rejected[unsigned(UsStatus::kLate)],
      s.rejected[unsigned(UsStatus::kOverlap)], s.rejected[unsigned(UsStatus::kBadFrame)],
      s.rejected[unsigned(UsStatus::kBadProfile)], s.sent, s.underrun, s.mismatched, s.bursts_checked, s.bursts_exact,
      s.words_checked);
  if (!rise_shifts_.empty()) {
    std::string shifts;
    for (const auto& entry : rise_shifts_)
      shifts += " " + std::to_string(entry.first) + " (" + std::to_string(entry.second) + " bursts)";
    std::printf("%s: tx_en rises off the model, seen minus model in upstream bits:%s\n", name.c_str(),
                shifts.c_str());
  }
  if (s.start_ref_accepted > 0) {
    std::printf("%s: %" PRIu64 " grants with start_ref, %" PRIu64 " issued, %" PRIu64 " bursts exact, %" PRIu64
                " of them from before the upstream frame start\n",
                name.c_str(), s.start_ref_accepted, s.start_ref_issued, s.start_ref_exact, s.start_ref_before_frame);
  }
}

// profiles

UsProfile random_profile(Harness& h, unsigned max_repeats) {
  UsProfile profile;
  profile.preamble = h.random();
  profile.repeats = unsigned(h.random_below(max_repeats + 1));
  if (max_repeats > 6 && h.random_below(4) == 0) profile.repeats = 255;
  profile.delimiter = h.random();
  return profile;
}

std::vector<UsProfile> random_profiles(Harness& h, unsigned count, unsigned max_repeats) {
  std::vector<UsProfile> profiles;
  for (unsigned p = 0; p < count; ++p) profiles.push_back(random_profile(h, max_repeats));
  return profiles;
}

}  // namespace us
