#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x0A5C3A5C3A5C3ull;

std::vector<unsigned> shuffled(Harness& h, unsigned first, unsigned count) {
  std::vector<unsigned> values;
  for (unsigned i = 0; i < count; ++i) values.push_back(first + i);
  for (unsigned i = unsigned(values.size()); i > 1; --i) std::swap(values[i - 1], values[h.random_below(i)]);
  return values;
}

// rx_sd low from `from` to 300 words before `frame`, with line bits dropped
// inside the loss so that `frame` arrives at `offset`
void loss_until(DsBench& bench, uint64_t from, const TxFrame& frame, unsigned offset) {
  unsigned width = unsigned(bench.width());
  uint64_t until = bench.serdes.word_of(frame.line_bit) - 300;
  bench.serdes.add_loss(from, until - from, Serdes::Loss::kSdLow);
  unsigned current = bench.serdes.offset_of(frame.line_bit);
  bench.serdes.add_drop(from + 4, (current + width - offset) % width);
}

uint64_t codeword_word(DsBench& bench, const TxFrame& frame, unsigned codeword) {
  return bench.serdes.word_of(frame.line_bit + kPsbdBits + uint64_t(codeword) * kCodewordBits);
}

// Words rewritten after the SerDes: runs of uniform words whose value is
// chosen against the last bit of the word before, so that the length of a
// run without transitions is exact.
class WordEditor {
 public:
  enum class Run { kSame, kOpposite, kAlternate };

  explicit WordEditor(DsBench& bench) : bench_(bench) {
    bench.h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) {
      RxWord word = bench_.serdes.next(cycle);
      edit(word);
      data = word.data;
      sd = word.sd;
      bench_.predictor.push(word);
    };
  }

  // kSame: every word equal to the last bit before the run, so all `count`
  // words lack a transition. kOpposite: the first word flips, so only
  // count - 1 words lack one. kAlternate: every word flips.
  void add_run(uint64_t word, uint64_t count, Run kind) { runs_.push_back({word, count, kind}); }

 private:
  struct Span {
    uint64_t word, count;
    Run kind;
  };

  void edit(RxWord& word) {
    uint64_t index = bench_.serdes.words_since_start() - 1;
    unsigned width = unsigned(bench_.width());
    uint64_t mask = width == 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
    if (bench_.serdes.started()) {
      for (const Span& span : runs_) {
        if (index < span.word || index >= span.word + span.count) continue;
        bool value = last_bit_;
        if (span.kind == Run::kAlternate || (span.kind == Run::kOpposite && index == span.word)) value = !value;
        word.data = value ? mask : 0;
      }
    }
    last_bit_ = word.data & 1;
  }

  DsBench& bench_;
  std::vector<Span> runs_;
  bool last_bit_ = false;
};

unsigned slip_count_read(DsBench& bench) {
  return HBL_FIELD_GET(bench.read(kRegSyncStatus), HBL_SYNC_STATUS_BIT_OFFSET);
}

}  // namespace

// Compatibility mode at every slip latency from 1 to 16, a new bit offset at
// each lock. Every other lock is first interrupted by a loss of signal while
// the block is still slipping. bit_offset keeps counting slips modulo W.
HBL_TEST(probe_sync_compat_slips) {
  const unsigned width = unsigned(h.width());
  const unsigned locks = unsigned(h.plusarg("locks", 8));
  std::vector<unsigned> latencies = shuffled(h, 1, 16);
  const unsigned first_latency = unsigned(h.plusarg("first_latency", 0));

  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(3 * locks + 2, h.random() & kFieldMask, kPonid);
  SyncConfig config;
  config.compat = true;
  bench.write_sync_config(config);

  // slips more than 8 words into a loss of signal
  uint64_t loss_first_word = UINT64_MAX;
  uint64_t late_slips = 0;
  bench.h.on_line_cycle = [&](uint64_t cycle, const AxiBeat* beat, bool slip) {
    if (slip) {
      bench.serdes.slip_pulse(cycle);
      bench.check_slip(cycle);
      uint64_t word = bench.serdes.words_since_start();
      if (loss_first_word != UINT64_MAX && word > loss_first_word + 8) {
        ++late_slips;
        if (h.has_plusarg("verbose")) {
          std::printf("slip at word %llu, loss from word %llu\n", static_cast<unsigned long long>(word),
                      static_cast<unsigned long long>(loss_first_word));
        }
      }
    }
    if (beat) bench.checker.beat(*beat);
  };

  bench.serdes.set_slip_latency(latencies[first_latency % 16]);
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  std::vector<uint64_t> expected;
  size_t next = 0;
  for (unsigned k = 0; k < locks; ++k) {
    unsigned latency = latencies[(first_latency + k) % 16];
    bench.serdes.set_slip_latency(latency);
    bool interrupted = k % 2 == 1;
    std::string where = "lock " + std::to_string(k) + " slip latency " + std::to_string(latency);

    if (interrupted) {
      // a loss 40 to 600 words after the candidate, possibly mid-slip
      const TxFrame& aborted = frames[next];
      bench.run_to_word(bench.serdes.word_of(aborted.line_bit) - 100);
      loss_first_word = UINT64_MAX;
      uint64_t cut = bench.serdes.word_of(aborted.line_bit) + 40 + h.random_below(560);
      unsigned offset = unsigned(1 + h.random_below(width - 1));
      loss_until(bench, cut, frames[next + 1], offset);
      if (h.has_plusarg("verbose")) {
        std::printf("lock %u: pre-sync loss from word %llu to %llu, candidate word %llu\n", k,
                    static_cast<unsigned long long>(cut),
                    static_cast<unsigned long long>(bench.serdes.word_of(frames[next + 1].line_bit) - 300),
                    static_cast<unsigned long long>(bench.serdes.word_of(aborted.line_bit)));
      }
      bench.run_to_word(cut);
      loss_first_word = cut;
      bench.run_to_word(cut + 64);
      bench.expect_sync_status(0, -1, true, where + " during the loss in pre-sync");
      ++next;
    }

    // slips owed by the candidate once the loss has ended
    const TxFrame& candidate = frames[next];
    const TxFrame& confirm = frames[next + 1];
    bench.run_to_word(bench.serdes.word_of(candidate.line_bit) - 100);
    loss_first_word = UINT64_MAX;
    unsigned needed = bench.serdes.offset_of(candidate.line_bit);
    uint64_t slips_before = bench.slip_pulses;
    expected.push_back(confirm.line_bit);

    bench.run_to_word(bench.serdes.word_of(confirm.line_bit) + 4 * bench.words_per_cw());
    uint64_t slips = bench.slip_pulses - slips_before;
    if (slips != needed) {
      h.fail("ds: " + where + ": " + std::to_string(slips) + " slips issued, the candidate needs " +
             std::to_string(needed));
    }
    bench.expect_sync_status(2, int(bench.slip_pulses % width), false, where);
    const auto& syncs = bench.predictor.syncs();
    if (!syncs.empty() && syncs.back().offset != 0) {
      h.fail("ds: " + where + ": the confirming PSync arrived at offset " + std::to_string(syncs.back().offset));
    }
    if (k + 1 == locks) break;

    // loss in the delivered frame, ending before the next candidate
    uint64_t cut = bench.serdes.word_of(confirm.line_bit) + 6 * bench.words_per_cw() +
                   h.random_below(bench.words_per_frame() / 2);
    loss_until(bench, cut, frames[next + 2], unsigned(h.random_below(width)));
    bench.run_to_word(cut);
    loss_first_word = cut;
    bench.run_to_word(cut + 64);
    bench.expect_sync_status(0, int(bench.slip_pulses % width), true, where + " during the loss in sync");
    next += 2;
  }
  if (late_slips) h.fail("ds: " + std::to_string(late_slips) + " rx_slip pulses during a loss of signal");
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("probe_sync_compat_slips");
}

// A frame that moves later by d bits without a loss of signal: after
// loss_count missing PSyncs the word in which sync is lost is already
// searched, so the moved PSync starts a candidate and sync follows one frame
// later.
HBL_TEST(probe_sync_lof_relock) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  struct Case {
    unsigned loss_count;
    unsigned shift;  // bits the PSync lands after the expected position
    bool compat;
  };
  std::vector<Case> plan = {{1, 1, false},
                            {2, unsigned(1 + h.random_below(width - 1)), false},
                            {1, unsigned(width - 1), false},
                            {3, unsigned(width + h.random_below(3 * width)), false},
                            {1, unsigned(1 + h.random_below(8)), true}};
  // +far moves the PSync a long way past the expected one, so that the
  // block spends a while in hunt before the candidate
  if (h.has_plusarg("far")) {
    for (Case& c : plan) c.shift += unsigned(h.plusarg("far", 0)) * width;
  }
  if (h.has_plusarg("loss_all")) {
    for (Case& c : plan) c.loss_count = unsigned(h.plusarg("loss_all", 1));
  }
  // per case: lock (2 frames), loss_count missing, then relock
  unsigned frame_total = 2;
  for (const Case& c : plan) frame_total += c.loss_count + 2;
  bench.line.add_frames(frame_total + 2, h.random() & kFieldMask, kPonid);

  // the lock in which case k moves the frame takes the register value of
  // the hunt before it, so the next case's values are written ahead of the
  // move
  auto config_of = [&](size_t k) {
    SyncConfig config;
    config.loss_count = plan[k].loss_count;
    config.compat = plan[k].compat;
    return config;
  };
  bench.write_sync_config(config_of(0));
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();

  std::vector<uint64_t> expected = {frames[1].line_bit};
  bench.run_to_word(bench.serdes.word_of(frames[1].line_bit) + 3000);
  bench.expect_sync_status(2, -1, false, "first lock");
  size_t moved = 2;
  for (size_t k = 0; k < plan.size(); ++k) {
    const Case& c = plan[k];
    bool relock_compat = plan[std::min(k + 1, plan.size() - 1)].compat;
    bench.write_sync_config(config_of(std::min(k + 1, plan.size() - 1)));
    std::string where = "case " + std::to_string(k) + " loss_count " + std::to_string(c.loss_count) + " shift " +
                        std::to_string(c.shift);
    // drop nearly a frame just before the PSync of frames[moved]; the PSync
    // of frames[moved + 1] then lands `shift` bits after the expected one
    const TxFrame& gone = frames[moved];
    uint64_t drop_word = bench.serdes.word_of(gone.line_bit) - 10;
    bench.serdes.add_drop(drop_word, unsigned(kFrameBits - c.shift));
    size_t relock = moved + c.loss_count;  // the one that starts the candidate
    bench.run_to_word(drop_word + 1);
    uint64_t confirm_word = bench.serdes.word_of(frames[relock + 1].line_bit);
    expected.push_back(frames[relock + 1].line_bit);
    bench.run_to_word(bench.serdes.word_of(frames[relock].line_bit) + 3000);
    bench.expect_sync_status(1, -1, false, where + " between the candidate and its confirmation");
    bench.run_to_word(confirm_word + 3000);
    unsigned offset = bench.serdes.offset_of(frames[relock + 1].line_bit);
    bench.expect_sync_status(2, relock_compat ? int(bench.slip_pulses % width) : int(offset), false, where);
    if (relock_compat && offset != 0) {
      h.fail("ds: " + where + ": compatibility lock at offset " + std::to_string(offset));
    }
    moved = relock + 2;
  }
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("probe_sync_lof_relock");
}

// Loss of signal at exact words around the PSBd and the ends of a frame: the
// words carrying the first and last bit of the confirming PSync, the word
// after it, the last PSBd word, the first word of codeword 0, the last word of
// codeword 626 and the word after it. Odd cases use a one-word rx_sd glitch.
HBL_TEST(probe_sync_los_edges) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  enum Where { kPsyncFirst, kPsyncLast, kAfterPsync, kPsbdLast, kCodeword0, kCodeword626Last, kAfterFrame };
  const char* names[] = {"first PSync word", "last PSync word", "word after the PSync", "last PSBd word",
                         "first word of codeword 0", "last word of codeword 626", "word after codeword 626"};
  std::vector<unsigned> plan = shuffled(h, 0, 7);
  if (h.has_plusarg("case")) plan = {unsigned(h.plusarg("case", 0))};
  // per case: candidate, confirmation with the loss, two frames to relock,
  // and one that a second loss moves to a new offset
  const unsigned kPerCase = 5;
  bench.line.add_frames(unsigned(kPerCase * plan.size() + 1), h.random() & kFieldMask, kPonid);
  bench.write_sync_config(SyncConfig());
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();

  std::vector<uint64_t> expected;
  for (size_t k = 0; k < plan.size(); ++k) {
    const TxFrame* f = &frames[kPerCase * k];
    const TxFrame& confirm = f[1];
    uint64_t cut = 0;
    switch (plan[k]) {
      case kPsyncFirst:
        cut = bench.serdes.word_of(confirm.line_bit);
        break;
      case kPsyncLast:
        cut = bench.serdes.word_of(confirm.line_bit + 63);
        break;
      case kAfterPsync:
        cut = bench.serdes.word_of(confirm.line_bit + 63) + 1;
        break;
      case kPsbdLast:
        cut = bench.serdes.word_of(confirm.line_bit + kPsbdBits - 1);
        break;
      case kCodeword0:
        cut = codeword_word(bench, confirm, 0);
        break;
      case kCodeword626Last:
        cut = bench.serdes.word_of(confirm.line_bit + kFrameBits - 1);
        break;
      default:
        cut = bench.serdes.word_of(confirm.line_bit + kFrameBits - 1) + 1;
        break;
    }
    bool synced = plan[k] != kPsyncFirst && plan[k] != kPsyncLast;
    bool glitch = k % 2 == 1;
    uint64_t length = 1;
    if (!glitch) {
      bool late = plan[k] == kCodeword626Last || plan[k] == kAfterFrame;
      length = late ? 100 + h.random_below(200) : bench.serdes.word_of(f[2].line_bit) - 300 - cut;
    }
    bench.serdes.add_loss(cut, length, Serdes::Loss::kSdLow);
    // the next PSync starts a candidate unless the loss reaches it
    const TxFrame& relock = bench.serdes.word_of(f[2].line_bit) >= cut + length ? f[3] : f[4];
    if (synced) expected.push_back(confirm.line_bit);
    expected.push_back(relock.line_bit);
    std::string where = std::string(names[plan[k]]) + (glitch ? " (one-word glitch)" : "") + ", case " +
                        std::to_string(k);

    bench.run_to_word(cut + 50);
    if (!glitch) bench.expect_sync_status(0, -1, true, "just after a loss at the " + where);
    bench.run_to_word(bench.serdes.word_of(relock.line_bit) + 3000);
    bench.expect_sync_status(2, -1, false, "after the relock that follows a loss at the " + where);

    // move the next candidate to a new offset
    uint64_t second = bench.serdes.word_of(f[4].line_bit) + 4000 + h.random_below(4000);
    loss_until(bench, second, f[5], unsigned(h.random_below(width)));
    bench.run_to_word(second + 10);
  }
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 3000);
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("probe_sync_los_edges");
}

// Runs without transitions of exactly los_run and los_run - 1 words, runs
// whose first word has a transition at the word boundary, and runs of
// alternating uniform words, for several los_run values including 1.
HBL_TEST(probe_sync_flat_runs) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  WordEditor editor(bench);
  bench.line.add_noise(uint64_t(width) * 400);

  struct Case {
    unsigned los_run;
    unsigned length;
    WordEditor::Run kind;
    bool lost;
  };
  std::vector<Case> plan;
  std::vector<unsigned> runs = {1, 2, 64, unsigned(3 + h.random_below(200))};
  for (unsigned run : runs) {
    if (run > 1) plan.push_back({run, run - 1, WordEditor::Run::kSame, false});
    plan.push_back({run, run, WordEditor::Run::kOpposite, false});
    plan.push_back({run, 3 * run + 2, WordEditor::Run::kAlternate, false});
    plan.push_back({run, run, WordEditor::Run::kSame, true});
  }
  for (Case& c : plan) {
    if (c.kind == WordEditor::Run::kOpposite) c.lost = c.length - 1 >= c.los_run && c.length > 1;
  }

  // frames: two to lock, then one per case without a loss and three per
  // case with one
  unsigned frame_total = 2;
  for (const Case& c : plan) frame_total += c.lost ? 3 : 1;
  bench.line.add_frames(frame_total + 2, h.random() & kFieldMask, kPonid);
  SyncConfig config;
  config.los_run = plan[0].los_run;
  bench.write_sync_config(config);
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();

  std::vector<uint64_t> expected = {frames[1].line_bit};
  size_t frame = 1;
  for (size_t k = 0; k < plan.size(); ++k) {
    const Case& c = plan[k];
    std::string where = "los_run " + std::to_string(c.los_run) + " run of " + std::to_string(c.length) +
                        (c.kind == WordEditor::Run::kSame       ? " uniform words"
                         : c.kind == WordEditor::Run::kOpposite ? " words with a transition into the first"
                                                                : " alternating words");
    if (config.los_run != c.los_run) {
      config.los_run = c.los_run;
      bench.write_sync_config(config);
    }
    uint64_t start = codeword_word(bench, frames[frame], 20 + unsigned(h.random_below(300)));
    editor.add_run(start, c.length, c.kind);
    bench.run_to_word(start + c.length + 64);
    bench.expect_sync_status(c.lost ? 0 : 2, -1, false, "after a " + where);
    if (c.lost) {
      // relock on the next two frames
      expected.push_back(frames[frame + 2].line_bit);
      frame += 3;
    } else {
      frame += 1;
    }
    bench.run_to_word(bench.serdes.word_of(frames[frame].line_bit) + 2000);
    bench.expect_sync_status(2, -1, false, "one frame after a " + where);
  }
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("probe_sync_flat_runs");
}

namespace {

// IRQ_STATUS against the events the model raised since the last call, then
// both cleared; called in mid-frame, away from any event
void check_events(DsBench& bench, const std::string& where) {
  uint32_t status = bench.read(kRegIrqStatus) & kAllEvents;
  uint32_t expected = bench.predictor.event_mask();
  if (status != expected) {
    bench.h.fail("ds: IRQ_STATUS " + where + " is " + event_list(status) + ", model " + event_list(expected));
  }
  if (bench.h.apb_write(kRegIrqStatus, kAllEvents)) bench.h.fail("ds: IRQ_STATUS write failed");
  bench.predictor.clear_events();
}

uint64_t mid_frame(DsBench& bench, const TxFrame& frame) {
  return bench.serdes.word_of(frame.line_bit) + bench.words_per_frame() / 2;
}

}  // namespace

// SYNC_CTRL rewritten in sync: the distance, loss count, mode and confirm
// count of the lock are held until the next hunt, then all four apply.
HBL_TEST(probe_sync_ctrl_held) {
  const unsigned width = unsigned(h.width());
  const unsigned offset = unsigned(1 + h.random_below(width - 1));
  DsBench bench(h, offset);
  bench.line.add_noise(uint64_t(width) * 400);

  // psync flips per frame: 99 stands for a missing PSync
  const std::vector<unsigned> flips = {0, 0, 2, 99, 0, 99, 99, 99, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0};
  uint64_t sfc = h.random() & kFieldMask;
  for (size_t k = 0; k < flips.size(); ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    spec.psync_flip = random_flips(h, flips[k] == 99 ? 20 : flips[k]);
    bench.line.add_frame(spec);
  }
  uint64_t sync_slips = 0;
  bool in_sync = false;
  bench.h.on_line_cycle = [&](uint64_t cycle, const AxiBeat* beat, bool slip) {
    if (slip) {
      bench.serdes.slip_pulse(cycle);
      ++bench.slip_pulses;
      if (in_sync) ++sync_slips;
    }
    if (beat) bench.checker.beat(*beat);
  };

  SyncConfig config;
  bench.write_sync_config(config);
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  bench.run_to_word(mid_frame(bench, frames[1]));
  bench.expect_sync_status(2, int(offset), false, "after the first lock");
  check_events(bench, "after the first lock");

  // new values while in sync
  SyncConfig changed;
  changed.compat = true;
  changed.psync_dist = 0;
  changed.confirm_count = 3;
  changed.loss_count = 1;
  bench.write_sync_config(changed);
  in_sync = true;
  bench.run_to_word(mid_frame(bench, frames[2]));
  bench.expect_sync_status(2, int(offset), false, "after a PSync two bits off under a held distance of 2");
  check_events(bench, "after a PSync two bits off");
  bench.run_to_word(mid_frame(bench, frames[3]));
  bench.expect_sync_status(2, int(offset), false, "after one missing PSync under a held loss count of 3");
  check_events(bench, "after one missing PSync");
  bench.run_to_word(mid_frame(bench, frames[6]));
  bench.expect_sync_status(2, int(offset), false, "after two missing PSyncs");
  in_sync = false;
  bench.run_to_word(mid_frame(bench, frames[7]));
  bench.expect_sync_status(0, -1, false, "after three missing PSyncs");
  if (sync_slips) h.fail("ds: " + std::to_string(sync_slips) + " rx_slip pulses while in sync in internal mode");

  // the new values from this hunt on: slips, three confirmations, exact
  // PSyncs, and loss of frame at the first missing one
  bench.run_to_word(mid_frame(bench, frames[10]));
  bench.expect_sync_status(1, -1, false, "with two of three confirmations");
  bench.run_to_word(mid_frame(bench, frames[11]));
  bench.expect_sync_status(2, int(bench.slip_pulses % width), false, "after three confirmations");
  if (bench.slip_pulses != offset) {
    h.fail("ds: " + std::to_string(bench.slip_pulses) + " slips for a frame at offset " + std::to_string(offset));
  }
  bench.run_to_word(mid_frame(bench, frames[12]));
  bench.expect_sync_status(0, -1, false, "after a PSync one bit off with distance 0 and loss count 1");
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 3000);
  bench.expect_syncs({frames[1].line_bit, frames[11].line_bit, frames[16].line_bit});
  bench.finish();
  bench.report("probe_sync_ctrl_held");
}

// confirm_count and loss_count: sync at PSync confirm_count + 1 (0 acting as
// 1), a pre-sync miss that restarts the count, loss_count - 1 misses that a
// correct PSync clears, then loss of frame at loss_count misses. Each case is
// written during a loss of signal.
HBL_TEST(probe_sync_counts) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  struct Case {
    unsigned confirm, loss;
  };
  std::vector<Case> plan;
  if (h.has_plusarg("confirm") || h.has_plusarg("loss")) {
    plan.push_back({unsigned(h.plusarg("confirm", 1)), unsigned(h.plusarg("loss", 3))});
  } else {
    plan = {{0, 1}, {unsigned(2 + h.random_below(6)), unsigned(2 + h.random_below(4))}};
  }

  // PSync present or missing per frame, and the expected sync frames
  std::vector<bool> missing;
  std::vector<size_t> syncs;
  std::vector<size_t> loss_frames;  // a frame whose middle starts each case's loss
  for (const Case& c : plan) {
    loss_frames.push_back(missing.size());
    missing.push_back(true);
    unsigned needed = std::max(1u, c.confirm);
    if (needed >= 2) {
      // the candidate matches once, then misses: it is dropped
      missing.push_back(false);
      missing.push_back(false);
      missing.push_back(true);
    }
    for (unsigned i = 0; i <= needed; ++i) missing.push_back(false);
    syncs.push_back(missing.size() - 1);
    unsigned held = std::max(1u, c.loss);
    for (unsigned i = 0; i + 1 < held; ++i) missing.push_back(true);
    missing.push_back(false);
    for (unsigned i = 0; i + 1 < held; ++i) missing.push_back(true);
    missing.push_back(false);
    for (unsigned i = 0; i < held; ++i) missing.push_back(true);
  }
  // a last candidate that cannot confirm
  missing.push_back(false);
  uint64_t sfc = h.random() & kFieldMask;
  for (size_t k = 0; k < missing.size(); ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    if (missing[k]) spec.psync_flip = random_flips(h, 10 + unsigned(h.random_below(40)));
    bench.line.add_frame(spec);
  }
  std::printf("probe_sync_counts: %zu frames\n", missing.size());

  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  std::vector<uint64_t> expected;
  for (size_t k = 0; k < plan.size(); ++k) {
    const Case& c = plan[k];
    std::string where = "confirm_count " + std::to_string(c.confirm) + " loss_count " + std::to_string(c.loss);
    // a loss over the PSync of the case's first frame, with the new counts
    SyncConfig config;
    config.confirm_count = c.confirm;
    config.loss_count = c.loss;
    if (k > 0) {
      const TxFrame& first = frames[loss_frames[k]];
      uint64_t cut = bench.serdes.word_of(first.line_bit) - bench.words_per_frame() / 2;
      bench.serdes.add_loss(cut, bench.words_per_frame() / 2 + 100, Serdes::Loss::kSdLow);
      bench.run_to_word(cut + 64);
    }
    bench.write_sync_config(config);

    size_t sync = syncs[k];
    expected.push_back(frames[sync].line_bit);
    bench.run_to_word(mid_frame(bench, frames[sync - 1]));
    bench.expect_sync_status(1, -1, false, where + " one PSync before sync");
    bench.run_to_word(mid_frame(bench, frames[sync]));
    bench.expect_sync_status(2, -1, false, where + " at sync");
    unsigned held = std::max(1u, c.loss);
    size_t lost = sync + 3 * held;
    bench.run_to_word(mid_frame(bench, frames[lost - 1]));
    bench.expect_sync_status(2, -1, false, where + " one PSync before loss of frame");
    bench.run_to_word(mid_frame(bench, frames[lost]));
    bench.expect_sync_status(0, -1, false, where + " after loss of frame");
  }
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 3000);
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("probe_sync_counts");
}

// Compatibility mode among decoys: a decoy ahead of the true PSync takes the
// only candidate and is slipped to offset 0, and the true PSync meanwhile
// starts nothing. A second decoy one bit before or after the expected
// position must not confirm it; one bit after, it takes the next candidate
// itself. The block locks on the true PSyncs once the decoys have failed.
HBL_TEST(probe_sync_compat_decoy) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);
  const unsigned rounds = unsigned(h.plusarg("rounds", 3));

  // per round: a frame with a broken PSync and the first decoy, the true
  // frame with the second decoy, then frames to lock on, the last of which a
  // loss of signal cuts
  const unsigned kPerRound = 5;
  std::vector<bool> after;
  uint64_t sfc = h.random() & kFieldMask;
  for (unsigned r = 0; r < rounds; ++r) {
    after.push_back(h.random_below(2) == 1);
    uint64_t position = kPsbdBits + 1 + h.random_below(kFrameBits - kPsbdBits - 200);
    for (unsigned k = 0; k < kPerRound; ++k) {
      FrameSpec spec;
      spec.sfc = (sfc++) & kFieldMask;
      spec.ponid = kPonid;
      if (k == 0) {
        spec.psync_flip = random_flips(h, 24);
        spec.decoys.push_back({position, random_flips(h, unsigned(h.random_below(3)))});
      }
      if (k == 1) spec.decoys.push_back({after.back() ? position + 1 : position - 1, 0});
      bench.line.add_frame(spec);
    }
  }
  FrameSpec tail;
  tail.sfc = sfc & kFieldMask;
  tail.ponid = kPonid;
  bench.line.add_frame(tail);

  SyncConfig config;
  config.compat = true;
  bench.write_sync_config(config);
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  std::vector<uint64_t> expected;
  for (unsigned r = 0; r < rounds; ++r) {
    const TxFrame* f = &frames[kPerRound * r];
    // a decoy one bit late holds the candidate over the PSync of f[2]
    const TxFrame& lock = after[r] ? f[4] : f[3];
    expected.push_back(lock.line_bit);
    std::string where = "round " + std::to_string(r) + (after[r] ? " (decoy one bit late)" : " (decoy one bit early)");
    bench.run_to_word(bench.serdes.word_of(lock.line_bit) - bench.words_per_frame() / 2);
    bench.expect_sync_status(1, -1, false, where + " with the true candidate");
    bench.run_to_word(bench.serdes.word_of(lock.line_bit) + 3000);
    bench.expect_sync_status(2, int(bench.slip_pulses % width), false, where + " after the lock");
    const auto& syncs = bench.predictor.syncs();
    if (!syncs.empty() && syncs.back().offset != 0) {
      h.fail("ds: " + where + ": confirming PSync at offset " + std::to_string(syncs.back().offset));
    }
    uint64_t cut = bench.serdes.word_of(lock.line_bit) + 6000;
    loss_until(bench, cut, f[kPerRound], unsigned(h.random_below(width)));
    bench.run_to_word(cut + 64);
  }
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("probe_sync_compat_decoy");
}

// PSBd corner cases across locks: a jump right after the wrap, a PON-ID
// change whose HEC fails, a discarded confirming frame (the prediction stays
// empty), and relocks after loss of signal and loss of frame at unrelated
// SFCs, which are not jumps. Events are checked frame by frame.
HBL_TEST(probe_sync_sfc_edges) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  const uint64_t top = kFieldMask;
  const uint64_t other = 0x1F0F0F0F0F0F0ull;
  const uint64_t third = 0x0000000000001ull;
  struct Step {
    uint64_t sfc;
    unsigned sfc_flips;
    uint64_t ponid;
    unsigned ponid_flips;
    bool psync_missing;
  };
  const std::vector<Step> steps = {
      {top - 2, 0, kPonid, 0, false},  // 0 candidate
      {top - 1, 0, kPonid, 0, false},  // 1 sync
      {top, 0, kPonid, 0, false},      // 2
      {0, 0, kPonid, 0, false},        // 3 wrap, no jump
      {7, 0, other, 3, false},         // 4 jump after the wrap, new PON-ID fails HEC
      {8, 0, other, 2, false},         // 5 PON-ID change, corrected
      {9, 0, other, 0, false},         // 6
      {5000, 0, other, 0, false},      // 7 jump, then loss of signal in this frame
      {77, 0, other, 0, false},        // 8 candidate
      {1234, 3, other, 0, false},      // 9 sync, discarded: prediction stays empty
      {99999, 0, other, 0, false},     // 10 no jump
      {100000, 0, third, 3, true},     // 11 missing PSync, PON-ID fails
      {100001, 0, third, 0, true},     // 12
      {100002, 0, third, 0, true},     // 13 loss of frame
      {40, 0, third, 0, false},        // 14 candidate
      {41000, 0, third, 0, false},     // 15 sync at an unrelated SFC, PON-ID change
      {41001, 0, third, 0, false},     // 16
      {41003, 0, third, 0, false},     // 17 jump
      {41004, 0, third, 0, false},     // 18
  };
  for (const Step& step : steps) {
    FrameSpec spec;
    spec.sfc = step.sfc & kFieldMask;
    spec.ponid = step.ponid;
    spec.sfc_flip = random_flips(h, step.sfc_flips);
    spec.ponid_flip = random_flips(h, step.ponid_flips);
    if (step.psync_missing) spec.psync_flip = random_flips(h, 20);
    bench.line.add_frame(spec);
  }
  bench.write_sync_config(SyncConfig());
  h.set_watchdog(uint64_t(bench.line.frames().size() + 4) * bench.words_per_frame());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  for (size_t k = 1; k < steps.size(); ++k) {
    if (k == 7) {
      uint64_t cut = mid_frame(bench, frames[7]) - 200;
      bench.serdes.add_loss(cut, 100, Serdes::Loss::kSdLow);
    }
    bench.run_to_word(mid_frame(bench, frames[k]));
    check_events(bench, "in frame " + std::to_string(k));
    if (k == 4 || k == 6 || k == 11) bench.check_psbd_registers();
  }
  bench.expect_syncs({frames[1].line_bit, frames[9].line_bit, frames[15].line_bit});
  const Counters& counters = bench.predictor.counters();
  if (counters.sfc_jumps != 3) h.fail("ds: stimulus gives " + std::to_string(counters.sfc_jumps) + " jumps, not 3");
  bench.finish();
  bench.report("probe_sync_sfc_edges");
}
