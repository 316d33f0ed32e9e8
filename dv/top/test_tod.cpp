#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "common.h"
#include "cover_points.h"
#include "harness.h"
#include "tod_model.h"
#include "tod_regs.h"

using namespace tod_model;

namespace {

constexpr uint32_t kRegSyncCtrl = HBL_SYNC_CTRL_OFFSET;
constexpr uint32_t kRegSyncStatus = HBL_SYNC_STATUS_OFFSET;
constexpr uint32_t kRegIrqStatus = HBL_IRQ_STATUS_OFFSET;
constexpr uint32_t kRegIrqEnable = HBL_IRQ_ENABLE_OFFSET;

constexpr uint32_t kSyncCtrlReset = HBL_SYNC_CTRL_RESET;
constexpr uint32_t kEvAll = HBL_IRQ_ALL;

constexpr uint64_t kFrameBits = 155520ull * 8;
constexpr unsigned kLossCount = HBL_FIELD_GET(kSyncCtrlReset, HBL_SYNC_CTRL_LOSS_COUNT);
// the start after a line reset release, in line cycles
constexpr uint64_t kReleaseLatency = 16;
// no command is applied this close to a frame's PSync edge
constexpr uint64_t kQuietBefore = 2000;
constexpr uint64_t kQuietAfter = 600;
// the capture outcome is read this long after the frame's PSync edge
constexpr uint64_t kSettle = 3000;

struct FramePlan {
  uint64_t sfc = 0;
  bool sfc_broken = false;
  bool psync_broken = false;
};

struct Arrival {
  uint64_t frame = 0;
  uint64_t cycle = 0;
  unsigned position = 0;  // bits of the word before the PSync's first bit
  unsigned slips = 0;     // slips applied since the line reset, modulo W
};

// Frames of LineFrameSource behind a deserializer that obeys rx_slip and can
// drop bits, with windows of rx_sd low. Frame k starts at source bit
// offset + k * kFrameBits. Before start() the line carries random words.
class TodLine {
 public:
  TodLine(Harness& h, unsigned offset, uint64_t first_sfc)
      : h_(h),
        width_(unsigned(h.width())),
        offset_(offset),
        source_(h.width(), h.seed() * 6151 + 17, offset),
        next_sfc_(first_sfc & kSfcMask) {}

  void start() { started_ = true; }
  bool started() const { return started_; }

  // SFC and faults of frame k; later frames count on from its SFC. Must be
  // given before the frame's first bit is taken from the source.
  void plan(uint64_t frame, const FramePlan& plan) {
    if (frame < planned_through_) h_.fatal("frame " + std::to_string(frame) + " planned too late");
    plans_[frame] = plan;
  }
  const FramePlan& frame_plan(uint64_t frame) const { return built_.at(frame); }
  uint64_t frames_arrived() const { return arrivals_.size(); }
  const Arrival& arrival(uint64_t frame) const { return arrivals_.at(frame); }
  // SFC that frame k will carry when nothing else is planned
  uint64_t sfc_of(uint64_t frame) const {
    auto it = built_.find(frame);
    if (it != built_.end()) return it->second.sfc;
    uint64_t sfc = next_sfc_;
    for (uint64_t k = planned_through_; k < frame; k++) {
      auto plan = plans_.find(k);
      sfc = ((plan != plans_.end() ? plan->second.sfc : sfc) + 1) & kSfcMask;
    }
    auto plan = plans_.find(frame);
    return plan != plans_.end() ? plan->second.sfc : sfc;
  }

  void slip_request(uint64_t cycle) { slips_.push_back(cycle + 1 + h_.random_below(16)); }
  uint64_t slips() const { return applied_slips_; }
  unsigned phase() const { return phase_; }

  // At a line reset the word boundary returns to that of no slip, so the
  // bits skipped by the slips since the last multiple of W come again. Slips
  // still pending are dropped with the reset.
  void line_reset() {
    slips_.clear();
    const unsigned again = phase_;
    phase_ = 0;
    if (!started_ || again == 0) return;
    if (last_noise_) h_.fatal("a line reset repeats inserted bits");
    buffer_ &= (static_cast<unsigned __int128>(1) << count_) - 1;
    buffer_ |= static_cast<unsigned __int128>(last_word_ & ((1ull << again) - 1)) << count_;
    count_ += again;
    position_ -= again;
  }

  // the next words lose `bits` line bits, or carry `bits` random bits more
  void drop_bits(unsigned bits) { drop_ += bits; }
  void insert_bits(unsigned bits) { insert_ += bits; }
  void signal_loss(uint64_t first_cycle, uint64_t cycles) {
    loss_first_ = first_cycle;
    loss_end_ = first_cycle + cycles;
  }

  // source line bits before the next frame's first bit
  uint64_t bits_to_next_frame() const {
    const uint64_t next = offset_ + frames_arrived() * kFrameBits;
    return next > position_ ? next - position_ : 0;
  }
  uint64_t cycles_to_next_frame() const { return bits_to_next_frame() / width_; }
  uint64_t cycles_since_last_frame(uint64_t now) const {
    return arrivals_.empty() ? UINT64_MAX : now - arrivals_.back().cycle;
  }

  // one word; returns true with `arrival` when a frame's first bit is in it
  bool next(uint64_t cycle, uint64_t& data, bool& sd, Arrival& arrival) {
    if (!started_) {
      data = h_.random() & mask();
      sd = true;
      return false;
    }
    // A slip moves the word boundary one bit later. The one that brings the
    // count to a multiple of W returns the latency to that of no slip, so the
    // last W - 1 bits of the previous word come again.
    while (!slips_.empty() && slips_.front() <= cycle) {
      slips_.pop_front();
      applied_slips_++;
      phase_ = (phase_ + 1) % width_;
      if (phase_ != 0) {
        discard(1);
      } else {
        if (last_noise_) h_.fatal("a slip repeats inserted bits");
        const unsigned again = width_ - 1;
        buffer_ &= (static_cast<unsigned __int128>(1) << count_) - 1;
        buffer_ |= static_cast<unsigned __int128>(last_word_ & ((1ull << again) - 1)) << count_;
        count_ += again;
        position_ -= again;
      }
    }
    while (drop_ > 0) {
      const unsigned bits = std::min(drop_, 64u);
      discard(bits);
      drop_ -= bits;
    }
    const unsigned noise = std::min(insert_, width_);
    const unsigned taken = width_ - noise;
    insert_ -= noise;
    const uint64_t first = position_;
    data = noise ? (h_.random() & mask()) : 0;
    if (taken) {
      fill(taken);
      const uint64_t bits = uint64_t(buffer_ >> (count_ - taken)) & (taken == 64 ? ~0ull : ((1ull << taken) - 1));
      data = noise ? ((data << taken) | bits) & mask() : bits;
      count_ -= taken;
      position_ += taken;
    }
    last_word_ = data;
    last_noise_ = noise != 0;
    sd = !(cycle >= loss_first_ && cycle < loss_end_);

    if (taken == 0 || first + taken <= offset_) return false;
    const uint64_t frame = (first + taken - 1 - offset_) / kFrameBits;
    const uint64_t start = offset_ + frame * kFrameBits;
    if (start < first || frame < arrivals_.size()) return false;
    if (frame != arrivals_.size()) h_.fatal("frame " + std::to_string(frame) + " arrived out of order");
    arrival.frame = frame;
    arrival.cycle = cycle;
    arrival.position = noise + unsigned(start - first);
    arrival.slips = phase_;
    arrivals_.push_back(arrival);
    return true;
  }

 private:
  uint64_t mask() const { return width_ == 64 ? ~0ull : ((1ull << width_) - 1); }

  void discard(unsigned bits) {
    fill(bits);
    count_ -= bits;
    position_ += bits;
  }

  void fill(unsigned bits) {
    while (count_ < bits) {
      // the plan of a frame goes in just before its first bit is built
      const uint64_t from = source_.words() * width_;
      const uint64_t frame = source_.frames_started();
      if (offset_ + frame * kFrameBits < from + width_ && frame == planned_through_) apply_plan(frame);
      buffer_ = (buffer_ << width_) | source_.next_word();
      count_ += width_;
    }
  }

  void apply_plan(uint64_t frame) {
    FramePlan plan;
    plan.sfc = next_sfc_;
    auto it = plans_.find(frame);
    if (it != plans_.end()) plan = it->second;
    source_.set_sfc(plan.sfc);
    source_.break_sfc(plan.sfc_broken ? 1 : 0);
    source_.break_psync(plan.psync_broken ? 1 : 0);
    built_[frame] = plan;
    next_sfc_ = (plan.sfc + 1) & kSfcMask;
    planned_through_ = frame + 1;
  }

  Harness& h_;
  unsigned width_;
  unsigned offset_;
  LineFrameSource source_;
  bool started_ = false;
  unsigned __int128 buffer_ = 0;
  unsigned count_ = 0;
  uint64_t position_ = 0;
  uint64_t next_sfc_;
  uint64_t planned_through_ = 0;
  std::map<uint64_t, FramePlan> plans_;
  std::map<uint64_t, FramePlan> built_;
  std::vector<Arrival> arrivals_;
  std::deque<uint64_t> slips_;
  uint64_t applied_slips_ = 0;
  unsigned phase_ = 0;  // slips since the line reset, modulo W
  uint64_t last_word_ = 0;
  bool last_noise_ = false;
  unsigned drop_ = 0;
  unsigned insert_ = 0;
  uint64_t loss_first_ = UINT64_MAX;
  uint64_t loss_end_ = UINT64_MAX;
};

// Sync state as the frame synchronization section gives it for this line:
// PSyncs exactly one frame apart, default confirm and loss counts, and
// losses of signal placed away from every PSync.
class SyncTracker {
 public:
  enum State { kHunt, kPresync, kSync };

  SyncTracker(Harness& h, TodModel& model, bool compat) : h_(h), model_(model), compat_(compat) {}

  void line_reset() {
    state_ = kHunt;
    slips_ = 0;
    los_ = false;
    in_reset_ = true;
  }
  void line_release() { in_reset_ = false; }
  void slip() { slips_++; }
  // a new SYNC_CTRL.compat taken in hunt
  void set_compat(bool compat) { compat_ = compat; }
  bool signal_lost() const { return los_; }

  State state() const { return state_; }
  uint64_t syncs() const { return syncs_; }
  uint64_t losses() const { return losses_; }
  uint64_t compared() const { return compared_; }
  // SYNC_STATUS.bit_offset expected in sync
  unsigned offset() const { return compat_ ? unsigned(slips_ % unsigned(h_.width())) : locked_; }
  std::string last_compared() const { return last_compared_; }

  void word(uint64_t cycle, bool sd, const Arrival* arrival, const FramePlan* plan) {
    if (in_reset_) return;
    if (!sd) {
      if (!los_ && state_ == kSync) lose(cycle);
      los_ = true;
      state_ = kHunt;
      return;
    }
    los_ = false;
    if (!arrival) return;

    const bool psync = !plan->psync_broken;
    switch (state_) {
      case kHunt:
        if (psync) {
          state_ = kPresync;
          locked_ = arrival->position;
        }
        break;
      case kPresync:
        if (!psync) {
          state_ = kHunt;
          break;
        }
        state_ = kSync;
        syncs_++;
        missed_ = 0;
        check_position(*arrival);
        compare(*arrival, *plan);
        break;
      case kSync:
        if (psync) {
          missed_ = 0;
          check_position(*arrival);
          compare(*arrival, *plan);
        } else if (++missed_ == kLossCount) {
          lose(arrival->cycle);
          state_ = kHunt;
        } else {
          compare(*arrival, *plan);
        }
        break;
    }
  }

 private:
  void lose(uint64_t cycle) {
    losses_++;
    model_.sync_lost(cycle);
  }

  void check_position(const Arrival& arrival) {
    const unsigned expected = compat_ ? 0 : locked_;
    if (arrival.position != expected && position_faults_++ < 3)
      h_.fail("frame " + std::to_string(arrival.frame) + " PSync at bit " +
              std::to_string(arrival.position) + " of its word in sync, expected " +
              std::to_string(expected) + (compat_ ? " (the slips did not bring it to 0)" : ""));
  }

  // The arrival offset counts the slips made before a change to internal
  // mode as well as the PSync's place in the slipped word.
  void compare(const Arrival& arrival, const FramePlan& plan) {
    if (plan.sfc_broken) return;
    compared_++;
    const unsigned arrival_offset = arrival.slips + arrival.position;
    model_.frame(arrival.cycle, plan.sfc, arrival_offset);
    last_compared_ = "SFC " + std::to_string(plan.sfc) + " PSync at edge " + std::to_string(arrival.cycle) +
                     " arrival offset " + std::to_string(arrival_offset);
  }

  Harness& h_;
  TodModel& model_;
  bool compat_;
  State state_ = kHunt;
  bool los_ = false;
  bool in_reset_ = false;
  unsigned locked_ = 0;
  unsigned missed_ = 0;
  uint64_t slips_ = 0;
  uint64_t syncs_ = 0;
  uint64_t losses_ = 0;
  uint64_t compared_ = 0;
  unsigned position_faults_ = 0;
  std::string last_compared_;
};

struct CaptureRead {
  uint32_t status = 0;
  Time time;
  uint32_t frac = 0;
  bool raised = false;
  bool irq = false;
};

// Harness, line, sync tracker and model wired together, with the register
// accesses of the time-of-day unit.
class TodBench {
 public:
  TodBench(Harness& harness, bool compat, unsigned offset, uint64_t first_sfc)
      : h(harness),
        model(harness.width()),
        line(harness, offset, first_sfc),
        sync(harness, model, compat),
        compat_(compat) {
    staged.incr = nominal_increment(h.width());
    h.set_watchdog(60'000'000);
    h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) {
      Arrival arrival;
      const bool arrived = line.next(cycle, data, sd, arrival);
      if (!line.started()) return;
      sync.word(cycle, sd, arrived ? &arrival : nullptr, arrived ? &line.frame_plan(arrival.frame) : nullptr);
    };
    h.on_line_cycle = [this](uint64_t cycle, const AxiBeat*, bool slip) {
      if (!slip) return;
      if (!compat_) fail_limited("rx_slip pulsed in internal mode at cycle " + std::to_string(cycle));
      line.slip_request(cycle);
      sync.slip();
    };
    h.on_line_outputs = [this](const LineOutputs& out) {
      history_.push_back({out.cycle, out.tod_sec, out.tod_ns});
      if (history_.size() > 4096) history_.pop_front();
      if (!model.edge(out.cycle, out.pps, out.tod_sec, out.tod_ns))
        fail_limited("edge " + std::to_string(out.cycle) + ": pps " + std::to_string(out.pps) +
                     " tod " + std::to_string(out.tod_sec) + " s " + std::to_string(out.tod_ns) +
                     " ns, model: " + model.last_mismatch());
    };
    write(kRegSyncCtrl, kSyncCtrlReset | (compat ? HBL_SYNC_CTRL_COMPAT_MASK : 0u), "setup");
    write(kRegIrqEnable, kEvTodCapture, "setup");
    write(kRegIrqStatus, kEvAll, "setup");
  }

  ~TodBench() {
    h.rx_source = nullptr;
    h.on_line_cycle = nullptr;
    h.on_line_outputs = nullptr;
  }

  void fail_limited(const std::string& what) {
    if (failures_++ < 6) h.fail(what);
  }

  // APB

  void write(uint32_t address, uint32_t data, const std::string& where) {
    if (h.apb_write(address, data)) fail_limited(where + ": write of " + hex(address) + " ended with PSLVERR");
  }

  uint32_t read(uint32_t address, const std::string& where) {
    uint32_t value = 0;
    if (h.apb_read(address, value)) fail_limited(where + ": read of " + hex(address) + " ended with PSLVERR");
    return value;
  }

  void expect_read(uint32_t address, uint32_t expected, const std::string& where) {
    const uint32_t value = read(address, where);
    if (value != expected)
      fail_limited(where + ": " + hex(address) + " reads " + hex(value) + ", expected " + hex(expected));
  }

  // staged registers

  void stage_incr(uint64_t incr) {
    write(kRegTodIncrLo, uint32_t(incr), "TOD_INCR_LO");
    write(kRegTodIncrHi, uint32_t(incr >> 32), "TOD_INCR_HI");
    staged.incr = incr & kIncrMask;
  }

  void stage_set(uint64_t sec, uint32_t ns_written) {
    write(kRegTodSetSecLo, uint32_t(sec), "TOD_SET_SEC_LO");
    write(kRegTodSetSecHi, uint32_t(sec >> 32), "TOD_SET_SEC_HI");
    write(kRegTodSetNs, ns_written, "TOD_SET_NS");
    staged.set_sec = sec & kSecMask;
    staged.set_ns = stored_set_ns(ns_written);
  }

  void stage_step(uint32_t written) {
    write(kRegTodStep, written, "TOD_STEP");
    staged.step = stored_step(written);
  }

  void stage_capture(uint64_t sfc) {
    write(kRegTodCapSfcLo, uint32_t(sfc), "TOD_CAP_SFC_LO");
    write(kRegTodCapSfcHi, uint32_t(sfc >> 32), "TOD_CAP_SFC_HI");
    staged.capture_sfc = sfc & kSfcMask;
  }

  void expect_staged(const std::string& where) {
    expect_read(kRegTodIncrLo, uint32_t(staged.incr), where);
    expect_read(kRegTodIncrHi, uint32_t(staged.incr >> 32) & HBL_TOD_INCR_HI_INCR_MASK, where);
    expect_read(kRegTodSetSecLo, uint32_t(staged.set_sec), where);
    expect_read(kRegTodSetSecHi, uint32_t(staged.set_sec >> 32) & HBL_TOD_SET_SEC_HI_SEC_MASK, where);
    expect_read(kRegTodSetNs, staged.set_ns, where);
    expect_read(kRegTodStep, uint32_t(staged.step), where);
    expect_read(kRegTodCapSfcLo, uint32_t(staged.capture_sfc), where);
    expect_read(kRegTodCapSfcHi, uint32_t(staged.capture_sfc >> 32) & HBL_TOD_CAP_SFC_HI_SFC_MASK, where);
  }

  // A TOD_CTRL write, applied at one edge of its access. Returns PSLVERR.
  bool command(uint32_t commands, const std::string& where, bool may_fail = false) {
    model.begin_command(commands, staged, h.line_cycle());
    const bool error = h.apb_write(kRegTodCtrl, commands);
    if (error && !may_fail) fail_limited(where + ": TOD_CTRL write ended with PSLVERR");
    if (!model.finish_command(!error))
      fail_limited(where + ": TOD_CTRL " + hex(commands) +
                   (error ? " ended with PSLVERR but took effect"
                          : " shows at no edge of its access as the model applies it") +
                   "; model: " + model.describe());
    return error;
  }

  // TOD_SEC_LO captures the current time for the next two reads
  void check_time_read(const std::string& where) {
    const uint64_t first = h.line_cycle();
    const uint32_t low = read(kRegTodSecLo, where);
    const uint64_t last = h.line_cycle();
    const uint32_t high = read(kRegTodSecHi, where);
    const uint32_t ns = read(kRegTodNs, where);
    const uint64_t sec = uint64_t(low) | (uint64_t(high & HBL_TOD_SEC_HI_SEC_MASK) << 32);
    bool found = false;
    for (const auto& seen : history_)
      if (seen.cycle + 1 >= first && seen.cycle <= last + 1 && seen.sec == sec && seen.ns == ns) found = true;
    if (!found || (high & ~HBL_TOD_SEC_HI_SEC_MASK) != 0 || (ns & ~HBL_TOD_NS_NS_MASK) != 0)
      fail_limited(where + ": TOD_SEC/TOD_NS read " + std::to_string(sec) + " s " + std::to_string(ns) +
                   " ns (TOD_SEC_HI " + hex(high) + "), not the time at any edge of the TOD_SEC_LO read");
  }

  // capture status, captured time and TOD_CAPTURE against the accounts
  CaptureRead read_capture(const std::string& where) {
    CaptureRead r;
    r.status = read(kRegTodCapStatus, where);
    const uint32_t sec_low = read(kRegTodCapSecLo, where);
    const uint32_t sec_high = read(kRegTodCapSecHi, where);
    r.time.sec = uint64_t(sec_low) | (uint64_t(sec_high & HBL_TOD_CAP_SEC_HI_SEC_MASK) << 32);
    r.time.ns = read(kRegTodCapNs, where);
    r.frac = read(kRegTodCapFrac, where);
    r.raised = (read(kRegIrqStatus, where) & kEvTodCapture) != 0;
    h.run_pclk_cycles(4);
    r.irq = h.irq();
    constexpr uint32_t kCapStatusFields =
        HBL_TOD_CAP_STATUS_ARMED_MASK | HBL_TOD_CAP_STATUS_DONE_MASK | HBL_TOD_CAP_STATUS_MISSED_MASK;
    if ((r.status & ~kCapStatusFields) != 0 || (sec_high & ~HBL_TOD_CAP_SEC_HI_SEC_MASK) != 0 ||
        (r.time.ns & ~HBL_TOD_CAP_NS_NS_MASK) != 0)
      fail_limited(where + ": unused capture register bits set");
    if (r.irq != r.raised)
      fail_limited(where + ": irq " + std::to_string(r.irq) + " with TOD_CAPTURE " + std::to_string(r.raised) +
                   " the only enabled event");
    return r;
  }

  static bool flags_match(const Account& a, const CaptureRead& r) {
    return a.capture.armed == bool(r.status & kCapArmed) && a.capture.done == bool(r.status & kCapDone) &&
           a.capture.missed == bool(r.status & kCapMissed) && a.capture.raised == r.raised;
  }

  static bool time_match(const Account& a, const CaptureRead& r) {
    return a.capture.captured.sec == r.time.sec && a.capture.captured.ns == r.time.ns &&
           uint32_t(a.capture.captured.frac >> 12) == r.frac;
  }

  // how far the captured time lies from the first account's, in increments
  std::string increments_off(const CaptureRead& r) const {
    const Account& a = model.accounts().front();
    auto units = [](uint64_t sec, uint32_t ns, uint64_t frac) {
      return ((__int128(sec) * kNsPerSecond + ns) << kFracBits) + frac;
    };
    const __int128 seen = units(r.time.sec, r.time.ns, uint64_t(r.frac) << 12);
    const __int128 expected = units(a.capture.captured.sec, a.capture.captured.ns, a.capture.captured.frac);
    const double increments = double(seen - expected) / double(a.incr);
    char text[96];
    std::snprintf(text, sizeof text, "seen minus model %.4f increments, %.2f line bits", increments,
                  increments * h.width());
    return text;
  }

  static std::string describe(const CaptureRead& r) {
    return "status " + hex(r.status) + " TOD_CAPTURE " + std::to_string(r.raised) + " time " +
           std::to_string(r.time.sec) + " s " + std::to_string(r.time.ns) + " ns frac[43:12] " + hex(r.frac);
  }

  // Status and interrupt must agree with the model. When done is expected,
  // the captured time must equal that of exactly one surviving account, to
  // the bit. Clears TOD_CAPTURE afterwards when it was set.
  void expect_capture(const char* outcome, const std::string& where) {
    const CaptureRead r = read_capture(where);
    const std::string text = where + " (" + outcome + ")";
    const bool flags_known = model.filter([&](const Account& a) { return flags_match(a, r); }) != 0;
    if (!flags_known) {
      fail_limited(text + ": " + describe(r) + "; model: " + model.describe());
    } else if (r.status & kCapDone) {
      const size_t matches = model.filter([&](const Account& a) { return time_match(a, r); });
      if (matches == 0)
        fail_limited(text + ": captured " + describe(r) + " equals no surviving account (last frame " +
                     sync.last_compared() + ", " + increments_off(r) + "); model: " + model.describe());
      else if (matches != 1)
        fail_limited(text + ": captured time equals " + std::to_string(matches) + " accounts");
      else {
        captures_checked++;
        cover::hit("tod.capture_done");
      }
    }
    const std::string expected = outcome;
    const bool want_done = expected == "done", want_missed = expected == "missed";
    const bool want_armed = expected == "armed";
    if (bool(r.status & kCapDone) != want_done || bool(r.status & kCapMissed) != want_missed ||
        bool(r.status & kCapArmed) != want_armed)
      fail_limited(text + ": stimulus meant " + expected + ", status reads " + hex(r.status));
    else if (want_missed && flags_known)
      cover::hit("tod.capture_missed");
    if (r.raised) {
      write(kRegIrqStatus, kEvTodCapture, where);
      model.clear_raised();
    }
  }

  // waiting

  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    const uint64_t end = h.line_cycle() + limit;
    while (!done()) {
      if (h.line_cycle() > end) h.fatal("waited " + std::to_string(limit) + " line cycles for " + what);
      h.run_line_cycles(64);
    }
  }

  uint64_t frame_cycles() const { return kFrameBits / unsigned(h.width()); }

  // runs until frame k has arrived and `after` cycles more
  void run_past(uint64_t frame, uint64_t after = kSettle) {
    const uint64_t frames = frame + 3 - std::min(frame, line.frames_arrived());
    run_until([&] { return line.frames_arrived() > frame; }, frames * frame_cycles(),
              "frame " + std::to_string(frame));
    const uint64_t target = line.arrival(frame).cycle + after;
    if (h.line_cycle() < target) h.run_line_cycles(target - h.line_cycle());
  }

  // a point well away from every PSync, so an access there is applied
  // neither near a frame's arrival nor during its PSBd
  void wait_quiet() {
    run_until(
        [&] {
          return line.cycles_since_last_frame(h.line_cycle()) > kQuietAfter &&
                 line.cycles_to_next_frame() > kQuietBefore;
        },
        2 * frame_cycles(), "a quiet point");
  }

  void wait_sync(const std::string& where) {
    const uint64_t syncs = sync.syncs();
    run_until([&] { return sync.syncs() > syncs; }, 4 * frame_cycles(), "sync " + where);
    h.run_line_cycles(kSettle);
    const uint32_t status = read(kRegSyncStatus, where);
    if (HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE) != HBL_SYNC_STATE_SYNC ||
        HBL_FIELD_GET(status, HBL_SYNC_STATUS_BIT_OFFSET) != sync.offset())
      fail_limited(where + ": SYNC_STATUS " + hex(status) + ", expected sync at offset " +
                   std::to_string(sync.offset()));
  }

  // SYNC_CTRL with the default counts, written in a loss of signal
  void set_compat(bool compat, const std::string& where) {
    if (sync.state() != SyncTracker::kHunt || !sync.signal_lost())
      fail_limited(where + ": stimulus: SYNC_CTRL.compat written outside a loss of signal in hunt");
    write(kRegSyncCtrl, kSyncCtrlReset | (compat ? HBL_SYNC_CTRL_COMPAT_MASK : 0u), where);
    if (!sync.signal_lost())
      fail_limited(where + ": stimulus: the loss of signal ended before the SYNC_CTRL write completed");
    compat_ = compat;
    sync.set_compat(compat);
  }

  // Loss of signal in the middle of the next frame, with line bits removed
  // (shift < 0) or added so that the frame moves to another bit offset.
  void lose_signal(int shift) {
    wait_quiet();
    const uint64_t start = h.line_cycle() + 200;
    line.signal_loss(start, 40 + h.random_below(200));
    h.run_line_cycles(220);
    if (shift < 0) line.drop_bits(unsigned(-shift));
    else line.insert_bits(unsigned(shift));
  }

  // A line reset of 1 to 60 cycles, with the testbench's line, model, sync
  // tracker and staged values back at their reset state; returns the pclk
  // cycle of the release.
  uint64_t line_reset() {
    h.set_line_reset(true);
    line.line_reset();
    model.line_reset();
    sync.line_reset();
    h.run_line_cycles(1 + h.random_below(60));
    h.set_line_reset(false);
    const uint64_t release = h.pclk_cycle();
    model.line_release(h.line_cycle(), kReleaseLatency);
    sync.line_release();
    staged = Staged();
    staged.incr = nominal_increment(h.width());
    return release;
  }

  Harness& h;
  TodModel model;
  TodLine line;
  SyncTracker sync;
  Staged staged;
  uint64_t captures_checked = 0;

 private:
  struct Seen {
    uint64_t cycle, sec;
    uint32_t ns;
  };
  bool compat_;
  std::deque<Seen> history_;
  unsigned failures_ = 0;
};

// an increment other than `current` by at least 2^13 units, so accounts
// that applied a rate at different edges differ above bit 12
uint64_t random_incr(Harness& h, uint64_t current) {
  const uint64_t nominal = nominal_increment(h.width());
  for (;;) {
    uint64_t incr;
    switch (h.random_below(5)) {
      case 0:
        incr = h.random() & kIncrMask;
        break;
      case 1:
        incr = kIncrMask - h.random_below(1u << 20);
        break;
      default:
        incr = nominal + (h.random_below(uint64_t(1) << 38)) - (uint64_t(1) << 37);
        break;
    }
    incr &= kIncrMask;
    const uint64_t distance = incr > current ? incr - current : current - incr;
    if (distance >= (1u << 13) && incr != 0) return incr;
  }
}

uint32_t random_step(Harness& h) {
  int64_t step;
  switch (h.random_below(4)) {
    case 0:
      step = int64_t(h.random_below(2000)) - 1000;
      break;
    case 1:
      step = int64_t(h.random_below(2'000'000'000)) - 1'000'000'000;
      break;
    case 2:
      step = h.random_below(2) ? kStepLimit : -kStepLimit;
      break;
    default:
      step = int64_t(h.random_below(2'000'000)) - 1'000'000;
      break;
  }
  return uint32_t(int32_t(step));
}

// random set value, seconds anywhere in 48 bits
void stage_random_time(TodBench& bench) {
  Harness& h = bench.h;
  bench.stage_set(h.random() & kSecMask, uint32_t(h.random_below(kNsPerSecond)));
}

}  // namespace

// Timestamp of the programmed superframe against the model, to the bit, in
// internal (+compat=0) or compatibility mode (+compat=1). Every capture comes
// from another bit offset, and rate, step and set commands come between
// captures. A rate or step is applied at an unknown edge of its APB access,
// so the model keeps one account for every admissible edge and drops those
// that disagree with tod_sec, tod_ns and pps at any edge. Each captured time
// must equal exactly one surviving account.
//
// In compatibility mode the frame starts in the first half of the word and
// moves later by few bits, so fewer than W slips are issued. With
// +wide_slips=1 it moves by nearly a word at every relock instead, and the
// last capture must come after more than 2W slips since the line reset.
HBL_TEST(tod_capture) {
  const bool compat = h.plusarg("compat", 0) != 0;
  const bool wide_slips = compat && h.plusarg("wide_slips", 0) != 0;
  const unsigned width = unsigned(h.width());
  const uint64_t captures = h.plusarg("captures", 6);
  // a draw of its own, so the two modes of one seed lock at unrelated offsets
  if (compat) h.random();
  const unsigned offset = unsigned(h.random_below(compat && !wide_slips ? width / 2 : width));
  unsigned slips_left = width - 1 - offset;
  TodBench bench(h, compat, offset, h.random() & kSfcMask);

  stage_random_time(bench);
  bench.command(kSet, "initial set");
  bench.stage_incr(random_incr(h, nominal_increment(h.width())));
  bench.command(kRate, "initial rate");
  bench.line.start();
  bench.wait_sync("first lock");

  for (uint64_t round = 0; round < captures; round++) {
    const std::string where = "capture " + std::to_string(round);

    // a new bit offset for every other capture
    if (round % 2 == 1) {
      int shift = int(1 + h.random_below(width - 1));
      if (!compat && h.random_below(2)) shift = -shift;
      if (compat) {
        const unsigned relocks = unsigned((captures - round + 1) / 2);
        shift = int(std::min<uint64_t>(slips_left, 1 + h.random_below(std::max(1u, slips_left / relocks))));
        slips_left -= unsigned(shift);
        if (wide_slips) shift = int(width - 1 - h.random_below(width / 8));
      }
      bench.lose_signal(shift);
      bench.wait_sync(where + " relock");
    }

    // rate, step and set between captures
    bench.wait_quiet();
    switch (h.random_below(5)) {
      case 0:
        bench.stage_incr(random_incr(h, bench.staged.incr));
        bench.command(kRate, where + " rate");
        break;
      case 1:
        bench.stage_step(random_step(h));
        bench.command(kStep, where + " step");
        break;
      case 2:
        bench.stage_incr(random_incr(h, bench.staged.incr));
        bench.stage_step(random_step(h));
        bench.command(kRate | kStep, where + " rate and step");
        break;
      case 3:
        stage_random_time(bench);
        bench.stage_incr(random_incr(h, bench.staged.incr));
        bench.command(kSet | kRate, where + " set and rate");
        break;
      default:
        bench.stage_step(random_step(h));
        bench.command(kStep, where + " step");
        bench.wait_quiet();
        bench.stage_incr(random_incr(h, bench.staged.incr));
        bench.command(kRate, where + " rate");
        break;
    }
    bench.check_time_read(where);

    // arm for the next frame or the one after
    bench.wait_quiet();
    const uint64_t frame = bench.line.frames_arrived() + h.random_below(2);
    bench.stage_capture(bench.line.sfc_of(frame));
    bench.command(kArm, where + " arm");
    bench.expect_capture("armed", where + " before the frame");
    bench.run_past(frame);
    bench.expect_capture("done", where);
    if (wide_slips) std::printf("tod_capture: %s after %llu slips\n", where.c_str(),
                                static_cast<unsigned long long>(bench.line.slips()));
  }

  if (wide_slips && bench.line.slips() < 2 * uint64_t(width) + 1)
    h.fail("the last capture came after " + std::to_string(bench.line.slips()) + " slips, not more than 2W");

  if (bench.captures_checked != captures)
    h.fail(std::to_string(bench.captures_checked) + " of " + std::to_string(captures) + " captures checked");
  std::printf("tod_capture: %s mode, %llu captures, %llu syncs, %zu account(s) at the end\n",
              compat ? "compatibility" : "internal", static_cast<unsigned long long>(bench.captures_checked),
              static_cast<unsigned long long>(bench.sync.syncs()), bench.model.accounts().size());
}

// Captures around the SFC wraparound, jumps past, onto and around the
// programmed superframe, a discarded frame at it, loss of frame and loss of
// signal while armed, and disarm.
HBL_TEST(tod_sfc_edges) {
  TodBench bench(h, h.plusarg("compat", 0) != 0, unsigned(h.random_below(unsigned(h.width()))),
                 kSfcMask - 40);
  TodLine& line = bench.line;
  stage_random_time(bench);
  bench.command(kSet, "initial set");
  bench.line.start();
  bench.wait_sync("first lock");

  // arms for `target` at a quiet point; returns the next frame to arrive
  auto arm = [&](uint64_t target, const std::string& where) {
    bench.wait_quiet();
    bench.stage_capture(target);
    bench.command(kArm, where + " arm");
    bench.expect_capture("armed", where + " after arm");
    return line.frames_arrived();
  };
  auto plan = [&](uint64_t frame, uint64_t sfc, bool sfc_broken = false, bool psync_broken = false) {
    FramePlan p;
    p.sfc = sfc & kSfcMask;
    p.sfc_broken = sfc_broken;
    p.psync_broken = psync_broken;
    line.plan(frame, p);
  };
  uint64_t next = 0;

  // wrap from 2^51 - 1 to 0 before the target 0
  {
    const std::string where = "target 0 across the wrap";
    bench.wait_quiet();
    next = line.frames_arrived();
    plan(next, kSfcMask - 2);
    arm(0, where);
    bench.run_past(next + 1);
    bench.expect_capture("armed", where + " at 2^51 - 2");
    bench.run_past(next + 2);
    bench.expect_capture("armed", where + " at 2^51 - 1");
    bench.run_past(next + 3);
    bench.expect_capture("done", where);
  }

  // target 2^51 - 1, reached from just below
  {
    const std::string where = "target 2^51 - 1";
    bench.wait_quiet();
    next = line.frames_arrived();
    plan(next, kSfcMask - 2);
    arm(kSfcMask, where);
    bench.run_past(next + 1);
    bench.expect_capture("armed", where + " at 2^51 - 2");
    bench.run_past(next + 2);
    bench.expect_capture("done", where);
    bench.run_past(next + 3);
    bench.expect_capture("done", where + " after the wrap");
  }

  // jump past the target
  {
    const std::string where = "jump past";
    bench.wait_quiet();
    next = line.frames_arrived();
    const uint64_t target = (line.sfc_of(next) + 3) & kSfcMask;
    plan(next + 1, target + 5);
    arm(target, where);
    bench.run_past(next);
    bench.expect_capture("armed", where + " before the jump");
    bench.run_past(next + 1);
    bench.expect_capture("missed", where);
  }

  // 2^50 + 1 ahead lies before the target, 2^50 ahead past it
  {
    const std::string where = "jump by 2^50";
    bench.wait_quiet();
    next = line.frames_arrived();
    const uint64_t target = (line.sfc_of(next) + 4) & kSfcMask;
    plan(next + 1, target + (uint64_t(1) << 50) + 1);
    plan(next + 2, target + (uint64_t(1) << 50));
    arm(target, where);
    bench.run_past(next + 1);
    bench.expect_capture("armed", where + " at target + 2^50 + 1");
    bench.run_past(next + 2);
    bench.expect_capture("missed", where + " at target + 2^50");
  }

  // jumps below the target, across the wrap, then onto it
  {
    const std::string where = "jump onto the target";
    bench.wait_quiet();
    next = line.frames_arrived();
    const uint64_t target = h.random_below(4);
    plan(next, target - 50);
    plan(next + 1, target - 7);
    plan(next + 2, target - 100);
    plan(next + 3, target);
    arm(target, where);
    bench.run_past(next + 2);
    bench.expect_capture("armed", where + " below the target");
    bench.run_past(next + 3);
    bench.expect_capture("done", where);
  }

  // the target's own frame fails HEC; the next valid SFC is past it
  {
    const std::string where = "discarded target frame";
    bench.wait_quiet();
    next = line.frames_arrived();
    const uint64_t target = (line.sfc_of(next) + 1) & kSfcMask;
    plan(next + 1, target, true);
    arm(target, where);
    bench.run_past(next + 1);
    bench.expect_capture("armed", where + " after the discarded frame");
    bench.run_past(next + 2);
    bench.expect_capture("missed", where);
  }

  // disarm: the target passes without a capture
  {
    const std::string where = "disarm";
    bench.wait_quiet();
    next = line.frames_arrived();
    arm(line.sfc_of(next + 1), where);
    bench.wait_quiet();
    bench.command(kDisarm, where);
    bench.run_past(next + 2);
    bench.expect_capture("idle", where);
  }

  // loss of frame while armed: three missing PSyncs
  {
    const std::string where = "loss of frame";
    bench.wait_quiet();
    next = line.frames_arrived();
    for (uint64_t k = next + 1; k <= next + 3; k++) plan(k, line.sfc_of(k), false, true);
    arm(line.sfc_of(next + 20), where);
    bench.run_past(next + 2);
    bench.expect_capture("armed", where + " with two PSyncs missing");
    const uint64_t losses = bench.sync.losses();
    bench.run_past(next + 3);
    if (bench.sync.losses() != losses + 1) h.fail(where + ": stimulus did not lose sync");
    bench.expect_capture("missed", where);
    bench.wait_sync(where + " relock");
  }

  // loss of signal while armed, and a loss while not armed
  {
    const std::string where = "loss of signal";
    next = line.frames_arrived();
    arm(line.sfc_of(next + 20), where);
    bench.lose_signal(0);
    bench.h.run_line_cycles(kSettle);
    bench.expect_capture("missed", where);
    bench.wait_sync(where + " relock");
    bench.lose_signal(0);
    bench.h.run_line_cycles(kSettle);
    bench.expect_capture("missed", where + " again, not armed");
    bench.wait_sync(where + " second relock");
  }

  // TOD_CAP_SFC written after the arm applies at the next arm only
  {
    const std::string where = "TOD_CAP_SFC after the arm";
    bench.wait_quiet();
    next = line.frames_arrived();
    arm(line.sfc_of(next + 1), where);
    bench.stage_capture(line.sfc_of(next));
    bench.run_past(next);
    bench.expect_capture("armed", where + ", at the newly written SFC");
    bench.run_past(next + 1);
    bench.expect_capture("done", where + ", at the armed SFC");
  }
  std::printf("tod_sfc_edges: %llu captures checked, %llu losses of sync\n",
              static_cast<unsigned long long>(bench.captures_checked),
              static_cast<unsigned long long>(bench.sync.losses()));
}

// 1PPS over several seconds of model time: times set just below a second
// boundary, steps forward and back across it, the 2^48 wrap, and sets that
// move the seconds on without a pulse. The model checks pps at every edge.
HBL_TEST(tod_pps) {
  TodBench bench(h, false, 0, 0);
  const uint64_t incr_cycles_1us = 1000ull * (uint64_t(1) << kFracBits) / nominal_increment(h.width()) + 2;

  auto pulses_since = [&](uint64_t before, uint64_t wanted, const std::string& where) {
    const uint64_t seen = bench.model.pps_seen() - before;
    if (seen != wanted)
      h.fail(where + ": " + std::to_string(seen) + " pps pulses, the stimulus meant " + std::to_string(wanted));
  };

  // natural carries just after a set
  for (int round = 0; round < 3; round++) {
    const std::string where = "carry " + std::to_string(round);
    const uint64_t sec = h.random() & kSecMask & ~uint64_t(0xFF);
    const uint64_t before = bench.model.pps_seen();
    bench.stage_set(sec, kNsPerSecond - 900 + uint32_t(h.random_below(200)));
    bench.command(kSet, where + " set");
    h.run_line_cycles(incr_cycles_1us);
    pulses_since(before, 1, where);
    bench.check_time_read(where);
  }

  // a set that moves the seconds on never pulses
  {
    const std::string where = "set to the next second";
    bench.stage_set(1000, kNsPerSecond - 3000);
    bench.command(kSet, where + " first");
    const uint64_t before = bench.model.pps_seen();
    bench.stage_set(1001, 5);
    bench.command(kSet, where);
    h.run_line_cycles(100);
    pulses_since(before, 0, where);
  }

  // positive step across the boundary, then the far limit several times
  {
    const std::string where = "positive steps";
    bench.stage_set(2000, kNsPerSecond - 5'000'000);
    bench.command(kSet, where + " set");
    uint64_t before = bench.model.pps_seen();
    bench.stage_step(6'000'000);
    bench.command(kStep, where + " 6 ms");
    h.run_line_cycles(50);
    pulses_since(before, 1, where + " 6 ms");
    before = bench.model.pps_seen();
    bench.stage_step(uint32_t(kStepLimit));
    for (int i = 0; i < 5; i++) {
      bench.command(kStep, where + " limit");
      h.run_line_cycles(20 + h.random_below(50));
    }
    pulses_since(before, 5, where + " five steps of the limit");
    bench.check_time_read(where);
  }

  // negative steps back across the boundary, then the carry again
  {
    const std::string where = "negative steps";
    bench.stage_step(uint32_t(-5000));
    bench.stage_set(3000, 200);
    bench.command(kSet, where + " set");
    uint64_t before = bench.model.pps_seen();
    bench.command(kStep, where + " -5000 ns");
    h.run_line_cycles(10);
    pulses_since(before, 0, where + " back across");
    h.run_line_cycles(6 * incr_cycles_1us);
    pulses_since(before, 1, where + " forward again by the increment");
    before = bench.model.pps_seen();
    bench.stage_step(0x80000000u);
    if (bench.staged.step != -kStepLimit) h.fail("model step clamp");
    bench.expect_read(kRegTodStep, uint32_t(-kStepLimit), where + " TOD_STEP clamp");
    for (int i = 0; i < 3; i++) {
      bench.command(kStep, where + " limit");
      h.run_line_cycles(20 + h.random_below(50));
    }
    pulses_since(before, 0, where + " three steps of minus the limit");
    bench.check_time_read(where);
  }

  // fastest and slowest increments
  {
    const std::string where = "increment range";
    bench.stage_incr(kIncrMask);
    bench.stage_set(4000, kNsPerSecond - 2000);
    uint64_t before = bench.model.pps_seen();
    bench.command(kSet | kRate, where + " set and fastest rate");
    h.run_line_cycles(200);
    pulses_since(before, 1, where + " fastest");
    bench.stage_incr(1 + h.random_below(1u << 20));
    bench.stage_set(4001, kNsPerSecond - 1);
    before = bench.model.pps_seen();
    bench.command(kSet | kRate, where + " set and slow rate");
    h.run_line_cycles(300);
    bench.stage_step(1);
    bench.command(kStep, where + " 1 ns step");
    h.run_line_cycles(20);
    pulses_since(before, 1, where + " slow rate, carried by a 1 ns step");
    bench.stage_incr(nominal_increment(h.width()));
    bench.command(kRate, where + " nominal rate");
  }

  // the 2^48 wrap of the seconds, by the increment and by a step
  {
    const std::string where = "seconds wrap";
    bench.stage_set(kSecMask, kNsPerSecond - 300);
    uint64_t before = bench.model.pps_seen();
    bench.command(kSet, where + " set");
    h.run_line_cycles(incr_cycles_1us);
    pulses_since(before, 1, where + " by the increment");
    bench.stage_step(100'000);
    bench.stage_set(kSecMask, kNsPerSecond - 20'000);
    bench.command(kSet, where + " set again");
    before = bench.model.pps_seen();
    bench.command(kStep, where + " step");
    h.run_line_cycles(20);
    pulses_since(before, 1, where + " by a step");
    bench.stage_step(uint32_t(-50'000));
    bench.stage_set(0, 300);
    bench.command(kSet, where + " set to 0");
    before = bench.model.pps_seen();
    bench.command(kStep, where + " back across 0");
    h.run_line_cycles(20);
    pulses_since(before, 0, where + " back across 0");
  }

  // set and step in one write: the set only; rate and step in one write
  {
    const std::string where = "combined commands";
    bench.stage_set(5000, kNsPerSecond - 100'000);
    bench.stage_step(500'000);
    uint64_t before = bench.model.pps_seen();
    bench.command(kSet | kStep, where + " set and step");
    h.run_line_cycles(20);
    pulses_since(before, 0, where + " set and step");
    bench.stage_incr(random_incr(h, bench.staged.incr));
    bench.command(kRate | kStep, where + " rate and step");
    h.run_line_cycles(20);
    pulses_since(before, 1, where + " rate and step");
    bench.check_time_read(where);
  }

  // staged values are clamped on write
  {
    const std::string where = "clamps";
    bench.stage_set(6000, 0x3FFFFFFF);
    bench.expect_read(kRegTodSetNs, kSetNsLimit, where + " TOD_SET_NS");
    bench.stage_step(0x7FFFFFFF);
    bench.expect_read(kRegTodStep, uint32_t(kStepLimit), where + " TOD_STEP");
    uint64_t before = bench.model.pps_seen();
    bench.command(kSet, where + " set");
    h.run_line_cycles(2 * incr_cycles_1us);
    bench.command(kStep, where + " step");
    h.run_line_cycles(20);
    pulses_since(before, 2, where + ", carry after the set and the step");
    bench.expect_staged(where);
  }
  std::printf("tod_pps: %llu pulses over %llu edges, %zu account(s)\n",
              static_cast<unsigned long long>(bench.model.pps_seen()),
              static_cast<unsigned long long>(bench.model.edges_seen()), bench.model.accounts().size());
}

// An APB reset alone and a line reset alone while a capture is armed, each
// followed by an access in the first pclk cycle after the reset ends.
HBL_TEST(tod_resets) {
  const unsigned width = unsigned(h.width());
  TodBench bench(h, false, unsigned(h.random_below(width)), h.random() & kSfcMask);
  TodLine& line = bench.line;

  stage_random_time(bench);
  bench.command(kSet, "initial set");
  bench.stage_incr(random_incr(h, bench.staged.incr));
  bench.command(kRate, "initial rate");
  bench.stage_step(random_step(h));
  bench.line.start();
  bench.wait_sync("first lock");

  // APB reset alone: time, staged values, the armed capture and the
  // interrupt status all stay
  {
    const std::string where = "APB reset";
    bench.wait_quiet();
    const uint64_t frame = line.frames_arrived() + 1;
    bench.stage_capture(line.sfc_of(frame));
    bench.command(kArm, where + " arm");

    h.set_apb_reset(true);
    h.run_pclk_cycles(1 + h.random_below(20));
    h.set_apb_reset(false);
    bench.expect_capture("armed", where + ", first access");
    bench.expect_staged(where);

    bench.wait_quiet();
    h.set_apb_reset(true);
    h.run_time_ps(1 + h.random_below(10 * h.pclk_period_ps()));
    h.set_apb_reset(false);
    bench.command(kStep, where + ", step as first access");
    bench.check_time_read(where);
    bench.run_past(frame);
    bench.expect_capture("done", where + ", capture after the reset");

    // a step abandoned by an APB reset is applied at most once
    bench.wait_quiet();
    bench.model.begin_command(kStep, bench.staged, h.line_cycle());
    h.apb_start(true, kRegTodCtrl, kStep);
    h.run_pclk_cycles(h.random_below(6));
    const bool in_flight = h.apb_busy();
    if (!in_flight) {
      if (h.apb_last_error()) h.fail(where + ": TOD_CTRL step ended with PSLVERR");
      if (!bench.model.finish_command(!h.apb_last_error()))
        h.fail(where + ": TOD_CTRL step shows at no edge of its access; model: " + bench.model.describe());
    } else {
      h.set_apb_reset(true);
      h.run_pclk_cycles(1 + h.random_below(4));
      h.set_apb_reset(false);
      bench.expect_read(kRegTodStep, uint32_t(bench.staged.step), where + ", read after the abandoned step");
      h.run_line_cycles(100);
      bench.model.finish_command_either();
    }
    bench.check_time_read(where + ", after the abandoned step");

    // a capture raised, then an APB reset before software clears it
    bench.wait_quiet();
    const uint64_t second = line.frames_arrived();
    bench.stage_capture(line.sfc_of(second));
    bench.command(kArm, where + " second arm");
    bench.run_past(second);
    h.set_apb_reset(true);
    h.run_pclk_cycles(1 + h.random_below(20));
    h.set_apb_reset(false);
    bench.expect_capture("done", where + ", TOD_CAPTURE kept");
  }

  // line reset alone: time from 0, nominal increment, staged values and
  // capture at their reset values, capture disarmed without missed
  for (int round = 0; round < 2; round++) {
    const std::string where = "line reset " + std::to_string(round);
    bench.wait_quiet();
    const uint64_t frame = line.frames_arrived() + 1;
    bench.stage_incr(random_incr(h, bench.staged.incr));
    bench.stage_capture(line.sfc_of(frame));
    bench.command(kArm, where + " arm");

    const uint64_t release = bench.line_reset();

    // either PSLVERR and no effect, or a normal access
    if (round == 0) {
      const bool error = bench.command(kSet, where + ", set as first access", true);
      std::printf("%s: first access %s\n", where.c_str(), error ? "ended with PSLVERR" : "completed");
    } else {
      uint32_t value = 0;
      const bool error = h.apb_read(kRegTodCapStatus, value);
      std::printf("%s: first access %s\n", where.c_str(), error ? "ended with PSLVERR" : "completed");
      if (!error && value != 0)
        h.fail(where + ": TOD_CAP_STATUS reads " + hex(value) + " as the first access after the reset");
    }

    // accesses starting within 8 pclk cycles of the release may fail
    if (h.pclk_cycle() < release + 9) h.run_pclk_cycles(release + 9 - h.pclk_cycle());
    bench.write(kRegIrqEnable, kEvTodCapture, where);
    bench.expect_staged(where + ", staged values");
    const CaptureRead cleared = bench.read_capture(where + ", captured time");
    if (cleared.time.sec != 0 || cleared.time.ns != 0 || cleared.frac != 0)
      h.fail(where + ": captured time not 0 after the line reset: " + TodBench::describe(cleared));
    bench.expect_capture("idle", where + ", capture state");
    bench.check_time_read(where);
    bench.wait_sync(where + " relock");
    bench.run_past(std::max(frame, line.frames_arrived()));
    bench.expect_capture("idle", where + ", target frame passed");
  }

  // capture still works after both
  {
    const std::string where = "after the resets";
    bench.wait_quiet();
    const uint64_t frame = line.frames_arrived() + 1;
    bench.stage_capture(line.sfc_of(frame));
    bench.command(kArm, where + " arm");
    bench.run_past(frame);
    bench.expect_capture("done", where);
  }
  std::printf("tod_resets: %llu captures checked\n", static_cast<unsigned long long>(bench.captures_checked));
}

// Compatibility mode across line resets: lock with slips and capture, reset
// the line domain in the middle of traffic, then lock with slips again and
// capture. The deserializer returns to its word boundary of no slip at the
// reset, so the relock needs as many slips as the count before the reset
// modulo W, and the timestamp matches the model to the bit only when the
// block counts its slips from 0 again. Before every second reset a relock
// moves the frame later by nearly a word, so the count differs from the
// first lock's.
HBL_TEST(tod_slip_line_reset) {
  const unsigned width = unsigned(h.width());
  const uint64_t resets = h.plusarg("resets", 2);
  TodBench bench(h, true, unsigned(1 + h.random_below(width - 1)), h.random() & kSfcMask);
  TodLine& line = bench.line;

  const auto capture = [&](const std::string& where) {
    bench.wait_quiet();
    const uint64_t frame = line.frames_arrived() + h.random_below(2);
    bench.stage_capture(line.sfc_of(frame));
    bench.command(kArm, where + " arm");
    bench.run_past(frame);
    bench.expect_capture("done", where);
  };
  const auto start_time = [&](const std::string& where) {
    stage_random_time(bench);
    bench.command(kSet, where + " set");
    bench.stage_incr(random_incr(h, bench.staged.incr));
    bench.command(kRate, where + " rate");
  };

  start_time("initial");
  line.start();
  bench.wait_sync("first lock");
  capture("first lock");
  uint64_t slips_at_reset = 0;
  for (uint64_t round = 0; round < resets; round++) {
    const std::string where = "line reset " + std::to_string(round);
    if (round % 2 == 1) {
      bench.lose_signal(int(width - 1 - h.random_below(width / 8)));
      bench.wait_sync(where + ", wide relock before it");
      capture(where + ", wide relock before it");
    }

    // in sync, far from both PSyncs
    bench.run_until(
        [&] {
          return line.cycles_since_last_frame(h.line_cycle()) > kQuietAfter &&
                 line.cycles_to_next_frame() > bench.frame_cycles() / 2;
        },
        2 * bench.frame_cycles(), "a reset point");
    const uint64_t slips_before = line.slips() - slips_at_reset;
    slips_at_reset = line.slips();

    const uint64_t release = bench.line_reset();

    // the configuration is back at its reset values
    if (h.pclk_cycle() < release + 9) h.run_pclk_cycles(release + 9 - h.pclk_cycle());
    bench.write(kRegSyncCtrl, kSyncCtrlReset | HBL_SYNC_CTRL_COMPAT_MASK, where);
    bench.write(kRegIrqEnable, kEvTodCapture, where);
    start_time(where);
    bench.wait_sync(where + " relock");
    const uint64_t slips_after = line.slips() - slips_at_reset;
    if (slips_after != slips_before % width)
      h.fail(where + ": " + std::to_string(slips_after) + " slips to relock, the frame needs " +
             std::to_string(slips_before % width) + " after " + std::to_string(slips_before) +
             " slips before the reset");
    std::printf("tod_slip_line_reset: %s after %llu slips, relock with %llu\n", where.c_str(),
                static_cast<unsigned long long>(slips_before), static_cast<unsigned long long>(slips_after));
    capture(where);
  }

  if (bench.captures_checked != 1 + resets + resets / 2)
    h.fail(std::to_string(bench.captures_checked) + " of " + std::to_string(1 + resets + resets / 2) +
           " captures checked");
  std::printf("tod_slip_line_reset: %llu captures, %llu syncs, %llu slips in all\n",
              static_cast<unsigned long long>(bench.captures_checked),
              static_cast<unsigned long long>(bench.sync.syncs()), static_cast<unsigned long long>(line.slips()));
}

// Timestamps of frames locked in internal mode after a change from
// compatibility mode, in which the deserializer keeps its slips. The first
// lock slips the PSync from well into the word to offset 0. Each loss of
// signal writes the new mode and drops line bits, so that the PSync comes
// back at a chosen offset of the slipped words. One internal-mode capture has
// an arrival offset s + o of W or more and the other one below W, with a
// compatibility-mode lock at another slip count between them. The captures
// after an internal-mode sync are armed for the second frame after it, and
// those after a compatibility-mode sync for the next frame.
HBL_TEST(tod_mode_change) {
  const unsigned width = unsigned(h.width());
  const unsigned first_offset = width / 4 + unsigned(h.random_below(width - 1 - width / 4));
  TodBench bench(h, true, first_offset, h.random() & kSfcMask);
  TodLine& line = bench.line;

  const auto capture = [&](const std::string& where, uint64_t ahead) {
    const uint64_t frame = line.frames_arrived() + ahead - 1;
    bench.wait_quiet();
    if (line.frames_arrived() > frame)
      h.fatal(where + ": stimulus: frame " + std::to_string(frame) + " passed before the arm");
    bench.stage_capture(line.sfc_of(frame));
    bench.command(kArm, where + " arm");
    bench.expect_capture("armed", where + " before the frame");
    bench.run_past(frame, kQuietAfter);
    const uint64_t checked = bench.captures_checked;
    bench.expect_capture("done", where);
    return bench.captures_checked > checked;
  };

  // loss of signal 2,000 cycles into the frame of the last capture, or else
  // into the next frame, 400 cycles long, with the mode written and `drop`
  // line bits lost in it
  const auto lose_and_switch = [&](bool compat, unsigned drop, const std::string& where) {
    const uint64_t last = line.arrival(line.frames_arrived() - 1).cycle;
    if (h.line_cycle() + 100 < last + 2000) h.run_line_cycles(last + 2000 - h.line_cycle());
    else bench.run_past(line.frames_arrived(), 2000);
    const uint64_t first = h.line_cycle() + 1;
    line.signal_loss(first, 400);
    h.run_line_cycles(20);
    bench.set_compat(compat, where);
    line.drop_bits(drop);
    if (h.line_cycle() < first + 400) h.run_line_cycles(first + 400 - h.line_cycle());
  };

  stage_random_time(bench);
  bench.command(kSet, "initial set");
  bench.stage_incr(random_incr(h, nominal_increment(h.width())));
  bench.command(kRate, "initial rate");
  line.start();
  bench.wait_sync("first lock");
  if (line.slips() != first_offset)
    h.fail(std::to_string(line.slips()) + " slips for a PSync at bit " + std::to_string(first_offset));
  capture("compatibility mode", 1);

  const bool carry_first = h.random_below(2) != 0;
  unsigned position = 0;
  uint64_t expected_captures = 1;
  for (unsigned round = 0; round < 2; ++round) {
    const bool carry = (round == 0) == carry_first;
    const unsigned slipped = line.phase();
    const unsigned offset = carry ? width - slipped + unsigned(h.random_below(slipped))
                                  : 1 + unsigned(h.random_below(width - 1 - slipped));
    const std::string where = "internal mode " + std::to_string(round);
    lose_and_switch(false, (position + width - offset) % width, where);
    bench.wait_sync(where);
    const Arrival& locked = line.arrival(line.frames_arrived() - 1);
    position = locked.position;
    if (position != offset || locked.slips != slipped)
      h.fatal(where + ": stimulus: PSync at bit " + std::to_string(position) + " after " +
              std::to_string(locked.slips) + " slips, meant bit " + std::to_string(offset) + " after " +
              std::to_string(slipped));
    std::printf("tod_mode_change: %s: s %u, o %u, d %u\n", where.c_str(), slipped, position, slipped + position);
    if (capture(where + (carry ? ", d >= W" : ", d < W"), 2))
      cover::hit(carry ? "tod.mode_change_carry" : "tod.mode_change_no_carry");
    expected_captures++;
    if (round == 1) break;

    // back to compatibility mode, slipping to a count that leaves room for
    // the other case
    unsigned target = 1 + unsigned(h.random_below(width - 2));
    if (target == slipped) target = target % (width - 2) + 1;
    const unsigned more = (target + width - slipped) % width;
    lose_and_switch(true, (position + width - more) % width, "compatibility mode after " + where);
    bench.wait_sync("compatibility mode after " + where);
    position = 0;
    if (line.phase() != target)
      h.fail(std::to_string(line.slips()) + " slips, " + std::to_string(more) + " meant after " + where);
    capture("compatibility mode after " + where, 1);
    expected_captures++;
  }

  if (bench.captures_checked != expected_captures)
    h.fail(std::to_string(bench.captures_checked) + " of " + std::to_string(expected_captures) + " captures checked");
  std::printf("tod_mode_change: %llu captures, %llu syncs, %llu slips in all\n",
              static_cast<unsigned long long>(bench.captures_checked),
              static_cast<unsigned long long>(bench.sync.syncs()), static_cast<unsigned long long>(line.slips()));
}
