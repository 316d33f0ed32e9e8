#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "cover_points.h"
#include "harness.h"
#include "regs_model.h"

using namespace regs;

namespace {

// rx_sd high with random words, which never hold a PSync within the largest
// match distance, so every status register keeps its reset value
void drive_quiet_line(Harness& h, RegsModel& model) {
  if (h.plusarg("rx_low", 0)) {
    model.set_signal_present(false);
    h.rx_source = [](uint64_t, uint64_t& data, bool& signal) {
      data = 0;
      signal = false;
    };
    return;
  }
  model.set_signal_present(true);
  h.rx_source = [&h](uint64_t, uint64_t& data, bool& signal) {
    data = h.random();
    signal = true;
  };
  // rx_sd was low through the power-on reset
  h.run_line_cycles(20);
  h.apb_write(kIrqStatus, kEvAll);
}

// storage registers that can take three distinct values, so US_CTRL is left out
uint32_t random_rw(Harness& h) {
  std::vector<uint32_t> list;
  for (const RegInfo& info : register_map())
    if (info.access == Access::kReadWrite && (info.write_mask & (info.write_mask - 1)))
      list.push_back(info.offset);
  return list[h.random_below(list.size())];
}

// a write value that stores something other than each of `avoid`
uint32_t distinct_data(Harness& h, uint32_t offset, const std::vector<uint32_t>& avoid) {
  for (int attempt = 0; attempt < 64; attempt++) {
    const uint32_t data = static_cast<uint32_t>(h.random());
    const uint32_t value = RegsModel::write_value(offset, data);
    if (std::find(avoid.begin(), avoid.end(), value) == avoid.end()) return data;
  }
  h.fatal("no distinct write value for " + register_name(offset));
}

uint64_t typical_access_cycles(Harness& h) {
  uint64_t longest = 0;
  for (int i = 0; i < 6; i++) {
    uint32_t data;
    h.apb_read(kSyncCtrl, data);
    longest = std::max(longest, h.apb_last_cycles());
    h.run_pclk_cycles(h.random_below(3));
  }
  return longest;
}

void wait_access_end(Harness& h, const std::string& where) {
  const uint64_t start = h.pclk_cycle();
  while (h.apb_busy()) {
    if (h.pclk_cycle() - start > 1000) h.fatal(where + ": access still in flight after 1000 pclk");
    h.run_pclk_cycles(1);
  }
}

// reset hold: below a line cycle, a few pclk, or long
uint64_t random_hold_ps(Harness& h) {
  switch (h.random_below(4)) {
    case 0:
      return 1 + h.random_below(h.line_period_ps());
    case 1:
      return 1 + h.random_below(4 * h.pclk_period_ps());
    default:
      return 1 + h.random_below(200 * h.pclk_period_ps());
  }
}

// Delivered frame structure: sof on the first beat, codewords in order with
// every data word, tlast on codeword 626 unless truncated.
class FrameTracker {
 public:
  explicit FrameTracker(Harness& h) : h_(h), beats_per_codeword_(216 * 8 / h.width()) {}

  void on_beat(const AxiBeat& beat) {
    beats_++;
    last_beat_cycle_ = beat.cycle;
    if (first_beat_after_mark_ == 0) first_beat_after_mark_ = beat.cycle;
    if (!in_frame_) {
      if (!beat.sof || beat.cw_index != 0)
        h_.fail("beat at cycle " + std::to_string(beat.cycle) +
                " starts a frame without sof at codeword 0 (sof " + std::to_string(beat.sof) +
                ", cw_index " + std::to_string(beat.cw_index) + ")");
      in_frame_ = true;
      frames_started_++;
      codeword_ = 0;
      beat_in_codeword_ = 0;
    } else {
      if (beat.sof) h_.fail("sof inside a frame at cycle " + std::to_string(beat.cycle));
      if (beat_in_codeword_ == beats_per_codeword_) {
        codeword_++;
        beat_in_codeword_ = 0;
      }
      if (beat.cw_index != codeword_)
        h_.fail("cw_index " + std::to_string(beat.cw_index) + " at cycle " +
                std::to_string(beat.cycle) + ", expected " + std::to_string(codeword_));
    }
    beat_in_codeword_++;
    if (beat.last) {
      const bool whole = codeword_ == 626 && beat_in_codeword_ == beats_per_codeword_;
      if (beat.truncated) {
        truncated_++;
        if (beat_in_codeword_ != beats_per_codeword_)
          h_.fail("truncated frame ends inside a codeword at cycle " + std::to_string(beat.cycle));
      } else if (!whole) {
        h_.fail("tlast at codeword " + std::to_string(codeword_) + " beat " +
                std::to_string(beat_in_codeword_) + " without truncated");
      }
      frames_completed_++;
      in_frame_ = false;
    } else if (codeword_ == 626 && beat_in_codeword_ == beats_per_codeword_) {
      h_.fail("last beat of codeword 626 without tlast at cycle " + std::to_string(beat.cycle));
    }
  }

  // a line reset drops the frame in delivery
  void line_reset() { in_frame_ = false; }
  void mark() { first_beat_after_mark_ = 0; }
  uint64_t first_beat_after_mark() const { return first_beat_after_mark_; }
  uint64_t frames_completed() const { return frames_completed_; }
  uint64_t frames_truncated() const { return truncated_; }
  uint64_t beats() const { return beats_; }
  bool in_frame() const { return in_frame_; }

 private:
  Harness& h_;
  unsigned beats_per_codeword_;
  bool in_frame_ = false;
  unsigned codeword_ = 0;
  unsigned beat_in_codeword_ = 0;
  uint64_t beats_ = 0;
  uint64_t frames_started_ = 0;
  uint64_t frames_completed_ = 0;
  uint64_t truncated_ = 0;
  uint64_t last_beat_cycle_ = 0;
  uint64_t first_beat_after_mark_ = 0;
};

}  // namespace

HBL_TEST(reset_line_mid_access) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  drive_quiet_line(h, model);
  h.set_watchdog(50'000'000);
  h.run_pclk_cycles(20);
  check.write_all_random("setup");
  const uint64_t duration = typical_access_cycles(h);

  const uint64_t iterations = h.plusarg("iterations", 150);
  uint64_t hits = 0;
  for (uint64_t round = 0; round < iterations; round++) {
    const std::string where = "round " + std::to_string(round);
    const uint32_t target = random_rw(h);
    const bool write = h.random_below(4) != 0;
    const uint32_t old_value = model.stored(target);
    const uint32_t data = distinct_data(h, target, {old_value});

    h.apb_start(write, target, data);
    h.run_time_ps(h.random_below((duration + 2) * h.pclk_period_ps()));
    const bool hit = h.apb_busy();
    hits += hit;
    if (!hit) {
      if (h.apb_last_error()) h.fail(where + ": access ended with PSLVERR before the reset");
      if (write) model.apply_write(target, data);
      else if (h.apb_last_rdata() != old_value)
        h.fail(where + ": read " + register_name(target) + " gave " + hex(h.apb_last_rdata()) +
               ", expected " + hex(old_value));
    }

    h.set_line_reset(true);
    model.reset_line();
    h.run_time_ps(random_hold_ps(h));
    h.set_line_reset(false);
    const uint64_t release = h.pclk_cycle();
    wait_access_end(h, where);
    if (hit && !h.apb_last_error())
      h.fail(where + ": " + (write ? "write to " : "read of ") + register_name(target) +
             " in flight when the line reset started ended without PSLVERR");

    // first access after the release, within the 8-cycle window or just past
    if (h.pclk_cycle() == release) h.run_pclk_cycles(1);
    const uint32_t second = random_rw(h);
    const uint32_t second_data = distinct_data(h, second, {model.stored(second)});
    const uint64_t second_start = h.pclk_cycle();
    const bool second_error = h.apb_write(second, second_data);
    if (second_error && second_start - release > 8)
      h.fail(where + ": write to " + register_name(second) + " " +
             std::to_string(second_start - release) +
             " pclk cycles after the line reset release ended with PSLVERR");
    if (!second_error) model.apply_write(second, second_data);

    // nothing from before the reset lands later
    h.run_pclk_cycles(10);
    check.read(target, where + " after reset");
    check.read(second, where + " after reset");
    h.run_line_cycles(50);
    check.read(target, where + " later");
    check.read(kCdcStatus, where + " later");
    if (round % 16 == 15) {
      check.read_all(where + " full check");
      check.write_all_random(where + " refill");
    }
  }
  std::printf("%llu of %llu line resets hit an access in flight\n",
              static_cast<unsigned long long>(hits), static_cast<unsigned long long>(iterations));
  if (hits < iterations / 4) h.fail("too few resets hit an access in flight");
}

HBL_TEST(reset_apb_mid_access) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  drive_quiet_line(h, model);
  h.set_watchdog(50'000'000);
  h.run_pclk_cycles(20);
  check.write_all_random("setup");
  const uint64_t duration = typical_access_cycles(h);

  const uint64_t iterations = h.plusarg("iterations", 150);
  uint64_t hits = 0;
  for (uint64_t round = 0; round < iterations; round++) {
    const std::string where = "round " + std::to_string(round);
    const uint32_t target = random_rw(h);
    const bool write = h.random_below(4) != 0;
    const uint32_t old_value = model.stored(target);
    const uint32_t data = distinct_data(h, target, {old_value});
    const uint32_t new_value = RegsModel::write_value(target, data);

    h.apb_start(write, target, data);
    h.run_time_ps(h.random_below((duration + 2) * h.pclk_period_ps()));
    const bool hit = h.apb_busy();
    hits += hit;
    if (!hit) {
      if (h.apb_last_error()) h.fail(where + ": access ended with PSLVERR before the reset");
      if (write) model.apply_write(target, data);
      else if (h.apb_last_rdata() != old_value)
        h.fail(where + ": read " + register_name(target) + " gave " + hex(h.apb_last_rdata()) +
               ", expected " + hex(old_value));
    }

    h.set_apb_reset(true);
    h.run_time_ps(h.random_below(3) == 0 ? 1 + h.random_below(h.pclk_period_ps())
                                         : (1 + h.random_below(20)) * h.pclk_period_ps());
    h.set_apb_reset(false);
    h.run_pclk_cycles(1);

    // the next access works; an abandoned write shows at most once
    uint32_t seen = 0;
    if (h.apb_read(target, seen))
      h.fail(where + ": first read after the APB reset ended with PSLVERR");
    else if (hit && write ? (seen != old_value && seen != new_value) : seen != model.stored(target))
      h.fail(where + ": " + register_name(target) + " reads " + hex(seen) + " after the APB reset");
    if (hit && write) model.set_stored(target, seen);

    const uint32_t later = distinct_data(h, target, {old_value, new_value});
    check.write(target, later, 0xF, where + " after reset");
    check.read(target, where + " after reset");
    h.run_line_cycles(100);
    h.run_pclk_cycles(20);
    check.read(target, where + " later");
    check.read(kCdcStatus, where + " later");
    if (round % 10 == 9) check.read_all(where + " full check");
  }
  check.read_all("at the end");
  std::printf("%llu of %llu APB resets hit an access in flight\n",
              static_cast<unsigned long long>(hits), static_cast<unsigned long long>(iterations));
  if (hits < iterations / 4) h.fail("too few resets hit an access in flight");
}

namespace {

// The force and the sticky bit are set within 32 pclk of the last line edge,
// and the force is lifted once the clock has run again for 64 pclk. The
// restart is seen through a synchronizer, so the release is allowed this
// many pclk more before the force is required to be gone.
constexpr uint64_t kStopDetectPclk = 32;
constexpr uint64_t kReleasePclk = 64;
constexpr uint64_t kReleaseSyncPclk = 8;

void run_until_pclk(Harness& h, uint64_t cycle) {
  if (h.pclk_cycle() < cycle) h.run_pclk_cycles(cycle - h.pclk_cycle());
}

// a stop on a line in sync is taken as loss of signal when the clock resumes
void clock_stop_in_sync(Harness& h) {
  // internal mode and the reset counts, set while in hunt on the quiet line,
  // as the settings are held from the first candidate on
  h.apb_write(kSyncCtrl, HBL_SYNC_CTRL_RESET);
  h.apb_write(kLosCtrl, HBL_LOS_CTRL_RESET);

  const unsigned offset = static_cast<unsigned>(h.random_below(h.width()));
  LineFrameSource source(h.width(), h.seed(), offset);
  h.rx_source = [&source](uint64_t, uint64_t& data, bool& signal) {
    data = source.next_word();
    signal = true;
  };
  const uint64_t frame_words = source.words_per_frame();
  auto read = [&h](uint32_t address, const std::string& where) {
    uint32_t value = 0;
    if (h.apb_read(address, value)) h.fail(where + ": read " + register_name(address) + " failed");
    return value;
  };
  auto wait_sync = [&](const std::string& where) {
    const uint64_t limit = h.line_cycle() + 4 * frame_words;
    while ((read(kSyncStatus, where) & kSyncStateMask) != HBL_SYNC_STATE_SYNC) {
      if (h.line_cycle() > limit)
        h.fatal(where + ": no sync within four frames (bit offset " + std::to_string(offset) + ")");
      h.run_line_cycles(1000);
    }
  };

  const uint64_t rounds = h.plusarg("sync_rounds", 2);
  for (uint64_t round = 0; round < rounds; round++) {
    const std::string where = "in sync, round " + std::to_string(round);
    wait_sync(where + " before the stop");
    h.run_line_cycles(h.random_below(frame_words));
    h.apb_write(kIrqStatus, kEvAll);
    h.apb_write(kCdcStatus, kCdcStopped | kCdcTimeout);

    h.set_line_clock_running(false);
    const uint64_t stop = h.pclk_cycle();
    h.run_pclk_cycles(kStopDetectPclk + 1 + h.random_below(100));
    uint32_t status = read(kCdcStatus, where);
    if ((status & (kCdcLineStopped | kCdcStopped)) != (kCdcLineStopped | kCdcStopped))
      h.fail(where + ": CDC_STATUS " + hex(status) + " " + std::to_string(h.pclk_cycle() - stop) +
             " pclk after the stop, expected line_stopped and stopped");

    // while forced, the receive words count as lost
    h.set_line_clock_running(true);
    const uint64_t restart = h.pclk_cycle();
    h.run_line_cycles(20);
    status = read(kSyncStatus, where + " forced");
    if (h.pclk_cycle() < restart + kReleasePclk &&
        (status & (kSyncLos | kSyncStateMask)) != kSyncLos)
      h.fail(where + ": SYNC_STATUS " + hex(status) +
             " after the restart with the force held, expected hunt with los");
    status = read(kCdcStatus, where + " forced");
    if (h.pclk_cycle() < restart + kReleasePclk && !(status & kCdcLineStopped))
      h.fail(where + ": CDC_STATUS " + hex(status) + " " +
             std::to_string(h.pclk_cycle() - restart) +
             " pclk after the restart, expected line_stopped until 64");

    run_until_pclk(h, restart + kReleasePclk + kReleaseSyncPclk);
    status = read(kCdcStatus, where + " released");
    if (status != kCdcStopped)
      h.fail(where + ": CDC_STATUS " + hex(status) + " after the release, expected only stopped");
    status = read(kIrqStatus, where + " released");
    if (!(status & kEvSignalLost)) h.fail(where + ": no SIGNAL_LOST for the clock stop");
    if (status & (kEvSyncGained | kEvFrameLost))
      h.fail(where + ": IRQ_STATUS " + hex(status) +
             " at the release, expected no SYNC_GAINED or FRAME_LOST");

    // sync comes back after two PSyncs
    h.apb_write(kIrqStatus, kEvAll);
    wait_sync(where + " after the restart");
    status = read(kIrqStatus, where + " re-sync");
    if (!(status & kEvSyncGained)) h.fail(where + ": sync found again without SYNC_GAINED");
    if (status & (kEvFrameLost | kEvSignalLost))
      h.fail(where + ": IRQ_STATUS " + hex(status) + " after the re-sync");
  }
}

}  // namespace

HBL_TEST(line_clock_stop) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  drive_quiet_line(h, model);
  const bool signal = h.plusarg("rx_low", 0) == 0;
  h.set_watchdog(50'000'000);
  h.run_pclk_cycles(20);
  check.write_all_random("setup");

  const uint64_t rounds = h.plusarg("rounds", 12);
  for (uint64_t round = 0; round < rounds; round++) {
    const std::string where = "round " + std::to_string(round);
    const uint32_t target = random_rw(h);
    const uint32_t old_value = model.stored(target);
    const uint32_t data = distinct_data(h, target, {old_value});
    const uint32_t new_value = RegsModel::write_value(target, data);
    const bool write = h.random_below(3) != 0;
    const bool stop_first = h.random_below(2) != 0;
    const bool apb_reset = h.random_below(3) == 0;
    if (h.has_plusarg("verbose"))
      std::printf("%s: %s %s, clock stopped %s the access%s\n", where.c_str(),
                  write ? "write" : "read", register_name(target).c_str(),
                  stop_first ? "before" : "during", apb_reset ? ", APB reset in the stop" : "");

    // stop the clock before or during the access
    bool stopped_after_start = false;
    uint64_t stop = 0;
    if (stop_first) {
      h.set_line_clock_running(false);
      stop = h.pclk_cycle();
      h.run_pclk_cycles(h.random_below(4));
      h.apb_start(write, target, data);
    } else {
      h.apb_start(write, target, data);
      h.run_time_ps(h.random_below(4 * h.pclk_period_ps()));
      h.set_line_clock_running(false);
      stop = h.pclk_cycle();
      stopped_after_start = true;
    }
    wait_access_end(h, where);
    const bool timed_out = h.apb_last_error();
    const uint64_t cycles = h.apb_last_cycles();
    if (!timed_out && !stopped_after_start)
      h.fail(where + ": access with the line clock stopped ended without PSLVERR");
    if (timed_out && (cycles < 64 || cycles > 80))
      h.fail(where + ": timeout after " + std::to_string(cycles) + " pclk cycles, expected 64");

    bool maybe_late = false;
    if (timed_out) {
      model.set_timeout(true);
      model.set_pending(true);
      maybe_late = write;
    } else if (write) {
      model.apply_write(target, data);
    }

    // the stop shows in CDC_STATUS; line accesses fail at once while pending
    // and APB registers work
    run_until_pclk(h, stop + kStopDetectPclk + 1);
    model.set_line_stopped(true);
    model.set_stopped(true);
    model.set_loss_unknown(true);
    check.read(kCdcStatus, where + " stopped");
    check.read(kId, where + " stopped");
    if (timed_out) {
      uint32_t value;
      for (int i = 0; i < 3; i++) {
        const uint32_t offset = random_rw(h);
        const bool error = h.random_below(2) ? h.apb_write(offset, value = h.random(), 0xF)
                                             : h.apb_read(offset, value);
        if (!error) h.fail(where + ": line access while pending ended without PSLVERR");
        if (h.apb_last_cycles() > 3)
          h.fail(where + ": line access while pending took " +
                 std::to_string(h.apb_last_cycles()) + " pclk cycles");
      }
      if (h.random_below(2)) {
        check.write(kCdcStatus, kCdcTimeout, 0xF, where + " clear timeout while pending");
        check.read(kCdcStatus, where + " after clear");
      }
    }

    // the force belongs to the line domain and outlives an APB reset
    if (apb_reset) {
      h.set_apb_reset(true);
      h.run_pclk_cycles(1 + h.random_below(20));
      h.set_apb_reset(false);
      model.reset_apb();
      h.run_pclk_cycles(1 + h.random_below(4));
      check.read(kCdcStatus, where + " after an APB reset in the stop");
      check.read(kBuild, where + " after an APB reset in the stop");
    }

    // restart: the late answer clears pending, and the force stays for 64 pclk
    h.run_pclk_cycles(h.random_below(100));
    h.set_line_clock_running(true);
    const uint64_t restart = h.pclk_cycle();
    h.run_line_cycles(20);
    h.run_pclk_cycles(10);
    model.set_pending(false);
    check.read(kCdcStatus, where + " restarted");
    uint32_t status = 0;
    if (h.apb_read(kSyncStatus, status))
      h.fail(where + ": SYNC_STATUS read after the restart ended with PSLVERR");
    else if (h.pclk_cycle() < restart + kReleasePclk && !(status & kSyncLos))
      h.fail(where + ": SYNC_STATUS " + hex(status) + " " +
             std::to_string(h.pclk_cycle() - restart) +
             " pclk after the restart, expected los while the force holds");

    run_until_pclk(h, restart + kReleasePclk + kReleaseSyncPclk);
    model.set_line_stopped(false);
    check.read(kCdcStatus, where + " released");

    // the stop was a loss of signal, which ends with the force on a live line
    h.run_line_cycles(20);
    model.set_loss_unknown(false);
    if (signal) model.set_signal_lost_raised();
    check.read(kSyncStatus, where + " released");
    check.read(kIrqStatus, where + " released");
    check.write(kIrqStatus, kEvSignalLost, 0xF, where + " clear SIGNAL_LOST");
    check.read(kIrqStatus, where + " cleared");

    uint32_t seen = 0;
    if (h.apb_read(target, seen))
      h.fail(where + ": read after the restart ended with PSLVERR");
    else if (maybe_late ? (seen != old_value && seen != new_value) : seen != model.stored(target))
      h.fail(where + ": " + register_name(target) + " reads " + hex(seen) + " after the restart");
    if (maybe_late) model.set_stored(target, seen);

    // a late write lands before this one or never
    const uint32_t later = distinct_data(h, target, {old_value, new_value});
    check.write(target, later, 0xF, where + " after restart");
    h.run_line_cycles(200);
    check.read(target, where + " later");
    check.write(kCdcStatus, kCdcTimeout | kCdcStopped, 0xF, where + " clear timeout and stopped");
    check.read(kCdcStatus, where + " cleared");
  }
  check.read_all("at the end");

  if (signal) clock_stop_in_sync(h);
}

HBL_TEST(reset_mid_traffic) {
  const unsigned offset = static_cast<unsigned>(h.random_below(h.width()));
  LineFrameSource source(h.width(), h.seed(), offset);
  h.rx_source = [&source](uint64_t, uint64_t& data, bool& signal) {
    data = source.next_word();
    signal = true;
  };
  FrameTracker tracker(h);
  h.on_line_cycle = [&tracker](uint64_t, const AxiBeat* beat, bool) {
    if (beat) tracker.on_beat(*beat);
  };
  const uint64_t frame_words = source.words_per_frame();
  h.set_watchdog(40 * frame_words);

  auto wait_first_beat = [&](const std::string& where) {
    const uint64_t limit = h.line_cycle() + 4 * frame_words;
    while (tracker.first_beat_after_mark() == 0 && h.line_cycle() < limit) h.run_line_cycles(500);
    if (tracker.first_beat_after_mark() == 0)
      h.fatal(where + ": no beat within four frames (bit offset " + std::to_string(offset) + ")");
  };

  tracker.mark();
  wait_first_beat("start");

  const uint64_t rounds = h.plusarg("rounds", 3);
  for (uint64_t round = 0; round < rounds; round++) {
    const std::string where = "round " + std::to_string(round);

    // line reset somewhere in a delivering frame
    h.run_line_cycles(h.random_below(frame_words));
    h.set_line_reset(true);
    tracker.line_reset();
    const uint64_t beats_before = tracker.beats();
    h.run_line_cycles(1 + h.random_below(100));
    if (tracker.beats() != beats_before) h.fail(where + ": beat during the line reset");
    h.set_line_reset(false);
    const uint64_t release = h.line_cycle();
    tracker.mark();
    wait_first_beat(where + " after line reset");
    // two PSyncs are needed, so nothing comes out within one frame
    if (tracker.first_beat_after_mark() < release + frame_words - 64)
      h.fail(where + ": first beat " + std::to_string(tracker.first_beat_after_mark() - release) +
             " cycles after the line reset release, before a second PSync");
    const uint64_t completed = tracker.frames_completed();
    h.run_line_cycles(frame_words + frame_words / 2);
    if (tracker.frames_completed() <= completed) h.fail(where + ": no whole frame after re-lock");
    if (!h.failed()) cover::hit("reset.line_mid_traffic");

    // an APB reset leaves the line running
    h.run_line_cycles(h.random_below(frame_words));
    const uint64_t before = tracker.frames_completed();
    const uint64_t beats = tracker.beats();
    h.set_apb_reset(true);
    h.run_pclk_cycles(1 + h.random_below(50));
    h.set_apb_reset(false);
    h.run_pclk_cycles(2);
    uint32_t status = 0;
    if (h.apb_read(kSyncStatus, status)) h.fail(where + ": SYNC_STATUS read after APB reset failed");
    else if ((status & kSyncStateMask) != HBL_SYNC_STATE_SYNC)
      h.fail(where + ": SYNC_STATUS " + hex(status) + " after the APB reset, expected sync");
    h.run_line_cycles(frame_words + frame_words / 2);
    if (tracker.frames_completed() <= before || tracker.beats() == beats)
      h.fail(where + ": delivery stopped across the APB reset");
    if (tracker.frames_truncated() != 0) h.fail(where + ": truncated frame with a steady line");
    if (!h.failed()) cover::hit("reset.apb_mid_traffic");
  }
}
