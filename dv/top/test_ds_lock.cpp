#include <algorithm>
#include <string>
#include <vector>

#include "cover_points.h"
#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x2A5A5A5A5A5A5ull;

// Schedules a loss of signal from `from` up to a little before `frame` and
// drops line bits inside it, so that `frame` arrives at `offset`.
void loss_until(DsBench& bench, uint64_t from, const TxFrame& frame, unsigned offset) {
  unsigned width = unsigned(bench.width());
  uint64_t until = bench.serdes.word_of(frame.line_bit) - 300;
  bench.serdes.add_loss(from, until - from, Serdes::Loss::kSdLow);
  unsigned current = bench.serdes.offset_of(frame.line_bit);
  bench.serdes.add_drop(from + 4, (current + width - offset) % width);
}

std::vector<unsigned> shuffled(Harness& h, unsigned first, unsigned count) {
  std::vector<unsigned> values;
  for (unsigned i = 0; i < count; ++i) values.push_back(first + i);
  for (unsigned i = values.size(); i > 1; --i) std::swap(values[i - 1], values[h.random_below(i)]);
  return values;
}

#ifdef HBL_ONU
// The PHY's stream stays inside hbl_onu, so the subsystem build keeps no
// codewords and ends the line as DsBench::finish() does, with every check but
// the one of the delivered beats.
void prepare(DsBench& bench) { bench.predictor.set_keep_codewords(false); }

void finish_line(DsBench& bench, bool check_registers = true) {
  Harness& h = bench.h;
  bench.serdes.add_loss(bench.serdes.words_since_start(), UINT64_MAX / 2, Serdes::Loss::kSdLow);
  h.run_line_cycles(4 * bench.words_per_cw() + 200);
  bench.predictor.finish();
  if (!check_registers) return;
  bench.check_counters();
  const uint32_t status = bench.read(kRegIrqStatus) & kAllEvents;
  const uint32_t expected = bench.predictor.event_mask();
  if (status != expected) h.fail("ds: IRQ_STATUS " + event_list(status) + ", model " + event_list(expected));
  if (bench.predictor.ponid_known() || bench.predictor.frames_in_sync() > 0) bench.check_psbd_registers();
  const uint32_t stats = bench.read(kRegStatsStatus) & (HBL_STATS_STATUS_SF_MASK | HBL_STATS_STATUS_SD_MASK);
  const uint32_t expected_stats = HBL_FIELD_SET(HBL_STATS_STATUS_SF, bench.predictor.sf()) |
                                  HBL_FIELD_SET(HBL_STATS_STATUS_SD, bench.predictor.sd());
  if (stats != expected_stats) {
    h.fail("ds: STATS_STATUS " + std::to_string(stats) + ", model " + std::to_string(expected_stats));
  }
  bench.expect_sync_status(0, -1, true, "after the final loss of signal");
  if (!h.failed()) bench.cover_frames();
}

// A block that locks late is in sync only where the oracle is, so none of
// its frame counters may pass the oracle's. A lock on a decoy would add HEC
// fails, missed PSyncs and uncorrectable codewords that the oracle has not.
uint64_t check_late_lock_counters(DsBench& bench) {
  Harness& h = bench.h;
  if (h.apb_write(kRegSnapshot, HBL_SNAPSHOT_TAKE_MASK)) h.fail("ds: SNAPSHOT write failed");
  const auto oracle = bench.predictor.counters().as_array();
  uint64_t delivered = 0;
  for (unsigned i = 0; i < oracle.size(); ++i) {
    const uint32_t value = bench.read(kRegCounters + 4 * i);
    if (std::string(counter_name(i)) == "FRAMES_DELIVERED") delivered = value;
    if (std::string(counter_name(i)) == "BER_LAST") continue;
    if (value > oracle[i]) {
      h.fail(std::string("ds: counter ") + counter_name(i) + " reads " + std::to_string(value) +
             ", above the oracle's " + std::to_string(oracle[i]));
    }
  }
  return delivered;
}
#else
void prepare(DsBench&) {}

void finish_line(DsBench& bench, bool check_registers = true) { bench.finish(check_registers); }
#endif

}  // namespace

// Lock from every bit offset, in internal and in compatibility mode: sync at
// the second PSync, that frame delivered first. Each lock ends with a loss of
// signal that moves the next frame to another offset.
HBL_TEST(ds_lock_offsets) {
  const unsigned width = unsigned(h.width());
  const unsigned first = unsigned(h.plusarg("first_offset", 0));
  const unsigned count = std::min(unsigned(h.plusarg("offsets", width)), width - first);
  const unsigned modes = unsigned(h.plusarg("modes", 3));  // bit 0 internal, bit 1 compatibility

  struct Lock {
    bool compat;
    unsigned offset;
  };
  std::vector<Lock> plan;
  for (bool compat : {false, true}) {
    if (!(modes & (compat ? 2u : 1u))) continue;
    for (unsigned offset : shuffled(h, first, count)) plan.push_back({compat, offset});
  }
  if (plan.empty()) h.fatal("no offsets selected");

  DsBench bench(h, plan[0].offset);
  prepare(bench);
  bench.serdes.set_slip_latency(unsigned(1 + h.random_below(16)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(unsigned(2 * plan.size() + 1), h.random() & kFieldMask, kPonid);
  SyncConfig config;
  config.compat = plan[0].compat;
  bench.write_sync_config(config);
  bench.serdes.start();

  const auto& frames = bench.line.frames();
  std::vector<uint64_t> expected;
  uint64_t slips_before = 0;
  for (size_t k = 0; k < plan.size(); ++k) {
    const TxFrame& candidate = frames[2 * k];
    const TxFrame& confirm = frames[2 * k + 1];
    const TxFrame& next = frames[2 * k + 2];
    expected.push_back(confirm.line_bit);
    std::string where = std::string(plan[k].compat ? "compatibility" : "internal") + " mode, offset " +
                        std::to_string(plan[k].offset);

    // slips are over well before the second PSync
    bench.run_to_word(bench.serdes.word_of(candidate.line_bit) + 5000);
    uint64_t confirm_word = bench.serdes.word_of(confirm.line_bit);
    bench.run_to_word(confirm_word + 4 * bench.words_per_cw());
    if (plan[k].compat) {
      uint64_t slips = bench.slip_pulses - slips_before;
      if (slips != plan[k].offset) {
        h.fail("ds: " + where + ": " + std::to_string(slips) + " slips issued, the frame needs " +
               std::to_string(plan[k].offset));
      }
      bench.expect_sync_status(2, int(bench.slip_pulses % width), false, where);
    } else {
      bench.expect_sync_status(2, int(plan[k].offset), false, where);
    }
    const auto& syncs = bench.predictor.syncs();
    if (plan[k].compat && !syncs.empty() && syncs.back().offset != 0) {
      h.fail("ds: " + where + ": the confirming PSync arrived at offset " + std::to_string(syncs.back().offset) +
             " after the slips, not 0");
    }
    if (k + 1 == plan.size()) break;

    // lose the signal somewhere in the delivered frame, change offset and mode
    uint64_t cut = confirm_word + 6 * bench.words_per_cw() + h.random_below(bench.words_per_frame() / 2);
    loss_until(bench, cut, next, plan[k + 1].offset);
    bench.run_to_word(cut + 20);
    bench.expect_sync_status(0, -1, true, "during the loss after " + where);
    if (plan[k + 1].compat != plan[k].compat) {
      config.compat = plan[k + 1].compat;
      bench.write_sync_config(config);
    }
    slips_before = bench.slip_pulses;
  }
  bench.expect_syncs(expected);
  finish_line(bench);
  bench.report("ds_lock_offsets");
}

// Compatibility mode across a line reset: lock with slips, reset the line
// domain in the middle of a delivered frame, and lock again. The deserializer
// is back at its word boundary of no slip after the reset, so the frames are
// at the first lock's offset again, and the block must issue as many slips as
// then and report that offset. Sync comes at the second PSync after the
// reset, and the frames from there are delivered as the model predicts. A
// model and scoreboard of their own follow the line up to the reset.
HBL_TEST(ds_lock_line_reset) {
  const unsigned width = unsigned(h.width());
  const unsigned offset = unsigned(1 + h.random_below(width - 1));
  DsBench bench(h, offset);
  bench.serdes.set_slip_latency(unsigned(1 + h.random_below(16)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(8, h.random() & kFieldMask, kPonid);
  SyncConfig config;
  config.compat = true;
  config.psync_dist = std::min(config.psync_dist, h.max_psync_dist());

  Predictor before(h.width());
  DsChecker before_checker(h, before, &bench.line);
  bool in_reset = false;
  bool after = false;
  h.rx_source = [&](uint64_t cycle, uint64_t& data, bool& sd) {
    RxWord word = bench.serdes.next(cycle);
    data = word.data;
    sd = word.sd;
    if (after) bench.predictor.push(word);
    else if (!in_reset) before.push(word);
  };
  h.on_line_cycle = [&](uint64_t cycle, const AxiBeat* beat, bool slip) {
    if (slip) {
      bench.serdes.slip_pulse(cycle);
      bench.check_slip(cycle);
    }
    if (beat) (after ? bench.checker : before_checker).beat(*beat);
  };
  bench.write_sync_config(config);
  before.set_sync_config(config);
  bench.serdes.start();
  const auto& frames = bench.line.frames();

  // first lock at frame 1
  bench.run_to_word(bench.serdes.word_of(frames[0].line_bit) + 5000);
  bench.run_to_word(bench.serdes.word_of(frames[1].line_bit) + 4 * bench.words_per_cw());
  if (bench.slip_pulses != offset)
    h.fail("ds: " + std::to_string(bench.slip_pulses) + " slips issued for the first lock, the frame needs " +
           std::to_string(offset));
  bench.expect_sync_status(2, int(offset), false, "at the first lock");
  if (before.syncs().size() != 1 || before.syncs()[0].line_bit != int64_t(frames[1].line_bit) ||
      before.syncs()[0].offset != 0)
    h.fail("ds: the model did not lock at frame 1 with the PSync at offset 0 before the reset");

  // reset in the middle of frame 3, frames 1 and 2 delivered
  const uint64_t cut = bench.serdes.word_of(frames[3].line_bit) + 6 * bench.words_per_cw() +
                       h.random_below(bench.words_per_frame() / 2);
  bench.run_to_word(cut);
  if (before_checker.codewords() < 2 * kCodewords)
    h.fail("ds: " + std::to_string(before_checker.codewords()) + " codewords checked before the reset, expected at least " +
           std::to_string(2 * kCodewords));
  if (bench.serdes.slips() != bench.slip_pulses) h.fatal("ds: a slip was pending at the line reset");
  h.set_line_reset(true);
  in_reset = true;
  bench.serdes.line_reset();
  h.run_line_cycles(1 + h.random_below(60));
  h.set_line_reset(false);
  const uint64_t release = h.pclk_cycle();
  bench.predictor = Predictor(h.width());
  after = true;
  const uint64_t slips_at_reset = bench.slip_pulses;

  // the configuration is back at its reset values; leave the loss of signal
  // that the reset starts with and clear what it raised
  if (h.pclk_cycle() < release + 9) h.run_pclk_cycles(release + 9 - h.pclk_cycle());
  h.run_line_cycles(8);
  h.apb_write(kRegIrqStatus, kAllEvents);
  bench.predictor.clear_events();
  bench.write_sync_config(config);
  if (bench.serdes.word_of(frames[4].line_bit) < bench.serdes.words_since_start() + 2000)
    h.fatal("ds: the reset ended too close to frame 4");

  // second lock at frame 5, at the first lock's offset
  bench.run_to_word(bench.serdes.word_of(frames[4].line_bit) + 5000);
  bench.run_to_word(bench.serdes.word_of(frames[5].line_bit) + 4 * bench.words_per_cw());
  const uint64_t slips = bench.slip_pulses - slips_at_reset;
  if (slips != offset)
    h.fail("ds: " + std::to_string(slips) + " slips issued after the line reset, the frame needs " +
           std::to_string(offset));
  bench.expect_sync_status(2, int(offset), false, "after the line reset");
  const auto& syncs = bench.predictor.syncs();
  if (!syncs.empty() && syncs.back().offset != 0)
    h.fail("ds: the confirming PSync after the reset arrived at offset " + std::to_string(syncs.back().offset) +
           " after the slips, not 0");

  bench.run_past_frame(frames[6]);
  bench.expect_syncs({frames[5].line_bit});
  bench.finish();
  std::printf("ds_lock_line_reset: offset %u, %llu codewords checked before the reset\n", offset,
              static_cast<unsigned long long>(before_checker.codewords()));
  bench.report("ds_lock_line_reset");
}

// PSyncs with exactly psync_dist flipped bits lock, with one more they start
// no candidate, and in sync they count as missing.
HBL_TEST(ds_psync_distance) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));

  // a distance above the build maximum is stored as the maximum
  if (h.apb_write(kRegSyncCtrl, HBL_FIELD_SET(HBL_SYNC_CTRL_PSYNC_DIST, 7))) h.fail("ds: SYNC_CTRL write failed");
  uint32_t stored = HBL_FIELD_GET(bench.read(kRegSyncCtrl), HBL_SYNC_CTRL_PSYNC_DIST);
  if (stored != 4) h.fail("ds: psync_dist 7 reads back as " + std::to_string(stored));

  bench.line.add_noise(uint64_t(width) * 400);
  uint64_t sfc = h.random() & kFieldMask;
  const unsigned kDistances = 5;
  for (unsigned distance = 0; distance < kDistances; ++distance) {
    // no candidate, candidate, sync, missing in sync, present in sync
    const unsigned flips[5] = {distance + 1, distance, distance, distance + 1, distance};
    for (unsigned f = 0; f < 5; ++f) {
      FrameSpec spec;
      spec.sfc = sfc++ & kFieldMask;
      spec.ponid = kPonid;
      spec.psync_flip = random_flips(h, flips[f]);
      bench.line.add_frame(spec);
    }
  }

  SyncConfig config;
  config.psync_dist = 0;
  bench.write_sync_config(config);
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  std::vector<uint64_t> expected;
  for (unsigned distance = 0; distance < kDistances; ++distance) {
    const TxFrame& sync_frame = frames[5 * distance + 2];
    const TxFrame& last = frames[5 * distance + 4];
    expected.push_back(sync_frame.line_bit);
    bench.run_to_word(bench.serdes.word_of(sync_frame.line_bit) + 4 * bench.words_per_cw());
    bench.expect_sync_status(2, -1, false, "at distance " + std::to_string(distance));
    if (distance + 1 == kDistances) break;
    const TxFrame& next = frames[5 * distance + 5];
    uint64_t cut = bench.serdes.word_of(last.line_bit) + 3000;
    loss_until(bench, cut, next, unsigned(h.random_below(width)));
    bench.run_to_word(cut + 20);
    config.psync_dist = distance + 1;
    bench.write_sync_config(config);
  }
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 3000);
  bench.expect_syncs(expected);
  bench.finish();
  // each distance was refused one flip above and accepted at it
  if (!h.failed()) {
    for (unsigned distance = 0; distance < kDistances; ++distance) {
      cover::hit("ds.psync_dist_" + std::to_string(distance) + "_accepted");
      cover::hit("ds.psync_dist_" + std::to_string(distance) + "_refused");
    }
  }
  bench.report("ds_psync_distance");
}

// Three decoys per frame at the wrong spacing, some with flipped bits: lock at
// the second true PSync, first from the start of the line and again after a
// loss of signal.
HBL_TEST(ds_decoys) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  prepare(bench);
  bench.line.add_noise(uint64_t(width) * 400);

  // Decoy i sits at start + k * step in frame k. Every step is positive, so
  // no window of one frame length holds two decoys of one sequence. Steps of
  // one bit and of one word test that only the exact frame spacing confirms.
  const unsigned kFrames = 10;
  const uint64_t steps[3] = {1, width, 64 + h.random_below(4000)};
  uint64_t starts[3];
  for (unsigned i = 0; i < 3; ++i) {
    uint64_t span = (kFrameBits - 64 - kPsbdBits - 60000) / 3;
    starts[i] = kPsbdBits + i * span + h.random_below(span - 2000);
  }
  uint64_t sfc = h.random() & kFieldMask;
  for (unsigned k = 0; k < kFrames; ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    // frame 0 carries decoys but no PSync
    if (k == 0) spec.psync_flip = random_flips(h, 24);
    for (unsigned i = 0; i < 3; ++i) {
      spec.decoys.push_back({starts[i] + k * steps[i], random_flips(h, unsigned(h.random_below(3)))});
    }
    bench.line.add_frame(spec);
  }

  bench.write_sync_config(SyncConfig());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  bench.run_to_word(bench.serdes.word_of(frames[2].line_bit) + 4 * bench.words_per_cw());
  bench.expect_sync_status(2, -1, false, "after the second true PSync");

  // relock among the decoys after a loss in frame 4 that ends before frame 6
  uint64_t cut = bench.serdes.word_of(frames[4].line_bit) + 5000;
  loss_until(bench, cut, frames[6], unsigned(h.random_below(width)));
  bench.run_to_word(bench.serdes.word_of(frames[9].line_bit) + 3000);
  bench.expect_syncs({frames[2].line_bit, frames[7].line_bit});
  finish_line(bench);
  bench.report("ds_decoys");
}

// More than three decoys per frame over many frames, with a loss of signal
// every few frames: the block may lock late, but every beat must belong to a
// frame that the line carried.
HBL_TEST(ds_decoys_dense) {
  const unsigned width = unsigned(h.width());
  const unsigned frame_count = unsigned(h.plusarg("frames", 200));
  const unsigned loss_every = 20;
  DsBench bench(h, unsigned(h.random_below(width)));
  prepare(bench);
  bench.line.add_noise(uint64_t(width) * 400);

  uint64_t sfc = h.random() & kFieldMask;
  std::vector<int64_t> true_psyncs;
  for (unsigned k = 0; k < frame_count; ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    unsigned decoys = 4 + unsigned(h.random_below(5));
    for (unsigned i = 0; i < decoys; ++i) {
      uint64_t bit = kPsbdBits + h.random_below(kFrameBits - kPsbdBits - 64);
      spec.decoys.push_back({bit, random_flips(h, unsigned(h.random_below(3)))});
    }
    const TxFrame& frame = bench.line.add_frame(spec);
    true_psyncs.push_back(int64_t(frame.line_bit));
  }

  // the scoreboard follows a block that locks at the second true PSync and
  // skips whole frames when the block locks later; the plain model is kept
  // beside it to report where it would lock
  bench.predictor.set_oracle(true_psyncs);
  bench.shadow = std::make_unique<Predictor>(h.width());
  bench.shadow->set_keep_codewords(false);
  bench.checker.set_late_lock(true);
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();

  const auto& frames = bench.line.frames();
  for (unsigned k = loss_every; k + 2 < frame_count; k += loss_every) {
    uint64_t cut = bench.serdes.word_of(frames[k].line_bit) + 4000 + h.random_below(8000);
    loss_until(bench, cut, frames[k + 1], unsigned(h.random_below(width)));
  }
  bench.run_past_frame(frames.back());
  finish_line(bench, false);
#ifdef HBL_ONU
  const uint64_t delivered = check_late_lock_counters(bench);
  bench.expect_sync_status(0, -1, true, "after the final loss of signal");
  std::printf("ds_decoys_dense: FRAMES_DELIVERED %llu of %llu frames (oracle), model locks %zu, oracle locks %zu\n",
              static_cast<unsigned long long>(delivered),
              static_cast<unsigned long long>(bench.predictor.frames_in_sync()), bench.shadow->syncs().size(),
              bench.predictor.syncs().size());
  if (delivered == 0) h.fail("ds: no frame delivered in " + std::to_string(frame_count) + " frames");
  return;
#endif

  unsigned oracle_frames = unsigned(bench.predictor.frames_in_sync());
  std::printf("ds_decoys_dense: %llu of %u frames delivered (%llu skipped for late lock), model locks %zu, "
              "oracle locks %zu\n",
              static_cast<unsigned long long>(bench.checker.frames()), oracle_frames,
              static_cast<unsigned long long>(bench.checker.skipped_frames()), bench.shadow->syncs().size(),
              bench.predictor.syncs().size());
  if (bench.checker.frames() == 0) h.fail("ds: no frame delivered in " + std::to_string(frame_count) + " frames");
}
