#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x0A5F0C3E19D27ull;
constexpr uint32_t kRegIrqEnable = HBL_IRQ_ENABLE_OFFSET;
constexpr uint32_t kStatsEvents =
    HBL_IRQ_SF_SET | HBL_IRQ_SF_CLEAR | HBL_IRQ_SD_SET | HBL_IRQ_SD_CLEAR | HBL_IRQ_INTERVAL_DONE;

constexpr unsigned kCorrectedSymbols = 0;
constexpr unsigned kCorrectedBits = 1;
constexpr unsigned kFramesDelivered = 3;
constexpr unsigned kFramesDiscarded = 4;
constexpr unsigned kBerLast = 10;

uint32_t counter_address(unsigned index) { return kRegCounters + 4 * index; }

// `count` single-bit errors spread over the given codewords, at most `per_cw`
// in each, so the corrected bits equal the corrected symbols
std::vector<SymbolError> single_bit_errors(Harness& h, const std::vector<unsigned>& codewords, unsigned count,
                                           unsigned per_cw) {
  std::vector<SymbolError> errors;
  for (unsigned cw : codewords) {
    std::vector<bool> used(kRsN, false);
    for (unsigned i = 0; i < per_cw && count > 0; ++i, --count) {
      unsigned position = unsigned(h.random_below(kRsN));
      while (used[position]) position = (position + 1) % kRsN;
      used[position] = true;
      errors.push_back({cw, position, uint8_t(1u << h.random_below(8))});
    }
  }
  if (count) h.fatal("stimulus: too few codewords for the single-bit errors");
  return errors;
}

std::vector<SymbolError> heavy_errors(DsBench& bench, unsigned codeword) {
  return random_symbol_errors(bench.line.rng(), codeword, kRsT + 1 + unsigned(bench.h.random_below(kRsT)));
}

void append(std::vector<SymbolError>& to, const std::vector<SymbolError>& from) {
  to.insert(to.end(), from.begin(), from.end());
}

// offset 0 puts the PSBd and codeword 0 on word boundaries, which the odd
// seeds use
unsigned pick_offset(Harness& h) {
  if (h.has_plusarg("offset")) return unsigned(h.plusarg("offset", 0)) % unsigned(h.width());
  return h.seed() % 2 ? 0 : unsigned(h.random_below(h.width()));
}

// the end of DsBench::finish without the IRQ_STATUS comparison of the
// statistics events, which the test clears as it goes
void finish_without_stats_events(DsBench& bench, bool check_ber_last) {
  Harness& h = bench.h;
  bench.serdes.add_loss(bench.serdes.words_since_start(), UINT64_MAX / 2, Serdes::Loss::kSdLow);
  h.run_line_cycles(4 * bench.words_per_cw() + 200);
  bench.checker.finish();
  if (h.apb_write(kRegSnapshot, HBL_SNAPSHOT_TAKE_MASK)) h.fail("SNAPSHOT write failed");
  auto expected = bench.predictor.counters().as_array();
  for (unsigned i = 0; i < expected.size(); ++i) {
    if (i == kBerLast && !check_ber_last) continue;
    uint32_t value = bench.read(counter_address(i));
    if (value != expected[i]) {
      h.fail(std::string("counter ") + counter_name(i) + " reads " + std::to_string(value) + ", model " +
             std::to_string(expected[i]));
    }
  }
  uint32_t status = bench.read(kRegIrqStatus) & kAllEvents & ~kStatsEvents;
  uint32_t model = bench.predictor.event_mask() & ~kStatsEvents;
  if (status != model) h.fail("IRQ_STATUS " + event_list(status) + ", model " + event_list(model));
  bench.check_psbd_registers();
}

}  // namespace

// Losses of signal at the edges of a frame (PSBd, codeword 0 word 0, every
// kind of word in codeword 626, the first word of the next PSBd), inside and
// at the PSBd of discarded frames, discarded frames back to back, a sync frame
// whose SFC fails, and uncorrectable codewords at both ends of a frame. Short
// bit-error intervals run across all of it.
HBL_TEST(probe_back_loss_edges) {
  const unsigned width = unsigned(h.width());
  const unsigned offset = pick_offset(h);
  DsBench bench(h, offset);
  const unsigned cw_words = bench.words_per_cw();
  bench.line.add_noise(uint64_t(width) * 300 + h.random_below(width));

  enum class Where { kNone, kPsbdLast, kCodeword, kNextPsync };
  struct Plan {
    bool discard = false;
    bool edge_errors = false;  // uncorrectable codewords 0 and 626
    bool full_edges = false;   // 16 errors in codewords 0 and 626
    Where where = Where::kNone;
    unsigned codeword = 0;
    unsigned word = 0;
    bool flat = false;
  };
  // segments, each starting with its sync frame
  std::vector<std::vector<Plan>> segments;
  auto cut = [](bool discard, Where where, unsigned codeword = 0, unsigned word = 0) {
    Plan plan;
    plan.discard = discard;
    plan.where = where;
    plan.codeword = codeword;
    plan.word = word;
    return plan;
  };
  Plan valid;
  Plan discard;
  discard.discard = true;
  Plan edges;
  edges.edge_errors = true;
  Plan full;
  full.full_edges = true;

  segments.push_back({edges, discard, discard, cut(true, Where::kCodeword, 300, 5)});
  segments.push_back({cut(false, Where::kCodeword, kCodewords - 1, 0)});
  segments.push_back({edges, cut(false, Where::kCodeword, kCodewords - 1, 1 + unsigned(h.random_below(cw_words - 2)))});
  segments.push_back({cut(false, Where::kCodeword, kCodewords - 1, cw_words - 1)});
  segments.push_back({valid, cut(false, Where::kNextPsync)});
  segments.push_back({cut(false, Where::kPsbdLast)});
  segments.push_back({cut(false, Where::kCodeword, 0, 0)});
  segments.push_back({discard, valid, cut(true, Where::kPsbdLast)});
  segments.push_back({discard, cut(true, Where::kCodeword, 0, 0)});
  segments.push_back({full, discard, cut(false, Where::kCodeword, 1, 0)});
  Plan flat_end = cut(false, Where::kCodeword, kCodewords - 1, unsigned(h.random_below(cw_words)));
  flat_end.flat = true;
  segments.push_back({edges, flat_end});
  segments.push_back({discard, edges});

  // frames: a candidate ahead of every segment, and one more when the loss
  // reaches the next PSync
  struct Loss {
    unsigned frame;
    Plan plan;
  };
  std::vector<Loss> losses;
  std::vector<unsigned> sync_frames;
  uint64_t sfc = h.random() & kFieldMask;
  unsigned index = 0;
  auto add = [&](const Plan& plan) {
    FrameSpec spec;
    spec.sfc = (sfc + index) & kFieldMask;
    spec.ponid = kPonid;
    if (plan.discard) spec.sfc_flip = random_flips(h, 3);
    // a few correctable codewords in every frame
    for (unsigned i = 0; i < 6; ++i) {
      append(spec.errors, random_symbol_errors(bench.line.rng(), 1 + unsigned(h.random_below(kCodewords - 2)),
                                               1 + unsigned(h.random_below(kRsT))));
    }
    if (plan.edge_errors) {
      append(spec.errors, heavy_errors(bench, 0));
      append(spec.errors, heavy_errors(bench, kCodewords - 1));
    }
    if (plan.full_edges) {
      append(spec.errors, random_symbol_errors(bench.line.rng(), 0, kRsT));
      append(spec.errors, random_symbol_errors(bench.line.rng(), kCodewords - 1, kRsT));
    }
    bench.line.add_frame(spec);
    if (plan.where != Where::kNone) losses.push_back({index, plan});
    return index++;
  };
  for (const auto& segment : segments) {
    Plan candidate;
    candidate.discard = h.random_below(2);
    add(candidate);
    sync_frames.push_back(index);
    for (const Plan& plan : segment) add(plan);
    const Plan& last = segment.back();
    bool reaches_psync = last.where == Where::kNextPsync || (last.where == Where::kCodeword && last.codeword > 600);
    if (reaches_psync) add(valid);
  }
  add(valid);

  const auto& frames = bench.line.frames();
  const unsigned kLossWords = 200;
  std::vector<uint64_t> cut_words;
  for (const Loss& loss : losses) {
    const TxFrame& frame = frames[loss.frame];
    uint64_t word = 0;
    switch (loss.plan.where) {
      case Where::kPsbdLast:
        word = bench.serdes.word_of(frame.line_bit + kPsbdBits - 1);
        break;
      case Where::kCodeword:
        word = bench.serdes.word_of(frame.line_bit + kPsbdBits + uint64_t(loss.plan.codeword) * kCodewordBits) +
               loss.plan.word;
        break;
      case Where::kNextPsync:
        word = bench.serdes.word_of(frames[loss.frame + 1].line_bit);
        break;
      default:
        break;
    }
    cut_words.push_back(word);
    if (loss.plan.flat) {
      // the run is complete at its 64th word
      bench.serdes.add_loss(word - 63, kLossWords + 63, Serdes::Loss::kFlat, h.random_below(2));
    } else {
      bench.serdes.add_loss(word, kLossWords, Serdes::Loss::kSdLow);
    }
    if (h.has_plusarg("verbose")) {
      std::printf("loss in frame %u at word %llu (codeword %u word %u)\n", loss.frame,
                  static_cast<unsigned long long>(word), loss.plan.codeword, loss.plan.word);
    }
  }

  StatsConfig stats;
  stats.ber_interval = unsigned(h.plusarg("interval", 2));
  stats.sf_set = 129;
  stats.sf_clear = 0;
  stats.sd_set = 1;
  stats.sd_clear = 40;
  bench.write_stats_config(stats);
  bench.write_sync_config(SyncConfig());
  h.set_watchdog(uint64_t(frames.size() + 4) * bench.words_per_frame());
  bench.serdes.start();

  // in hunt after each loss every count is final, so the registers must match
  // the model exactly
  for (uint64_t word : cut_words) {
    bench.run_to_word(word + kLossWords + 3 * cw_words);
    const std::string where = "after the loss at word " + std::to_string(word);
    bench.check_counters();
    uint32_t status = bench.read(kRegIrqStatus) & kAllEvents;
    if (status != bench.predictor.event_mask()) {
      h.fail(where + ": IRQ_STATUS " + event_list(status) + ", model " + event_list(bench.predictor.event_mask()));
    }
    uint32_t flags = bench.read(kRegStatsStatus);
    uint32_t model_flags = HBL_FIELD_SET(HBL_STATS_STATUS_SF, bench.predictor.sf()) |
                           HBL_FIELD_SET(HBL_STATS_STATUS_SD, bench.predictor.sd());
    if (flags != model_flags) {
      h.fail(where + ": STATS_STATUS " + hex(flags) + ", model " + hex(model_flags));
    }
    bench.expect_sync_status(0, -1, false, where);
  }
  bench.run_past_frame(frames.back());

  std::vector<uint64_t> expected;
  for (unsigned k : sync_frames) expected.push_back(frames[k].line_bit);
  bench.expect_syncs(expected);
  bench.finish();
  const Counters& counters = bench.predictor.counters();
  std::printf("model: delivered %u discarded %u truncated %u uncorrectable %u BER_LAST %u events %s\n",
              counters.frames_delivered, counters.frames_discarded, counters.frames_truncated,
              counters.uncorrectable_cws, counters.ber_last, event_list(bench.predictor.event_mask()).c_str());
  bench.report("probe_back_loss_edges (offset " + std::to_string(offset) + ")");
}

// Error counts built so that interval totals land exactly on the set and clear
// thresholds and one below them. A discarded frame inside an interval counts as
// a frame with no errors. BER_LAST, STATS_STATUS, the statistics events and
// irq are checked after every frame against counts derived here from the
// statistics rules, and against the model.
HBL_TEST(probe_back_ber_thresholds) {
  const unsigned width = unsigned(h.width());
  const unsigned interval = unsigned(h.plusarg("interval", 1 + h.seed() % 3));
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 300);

  // totals per interval: SF 50/5 and SD 49/6
  const std::vector<uint32_t> totals = {10, 49, 50, 6, 5, 50, 49, 5, 129, 0, 128, 6};
  StatsConfig stats;
  stats.ber_interval = interval;
  stats.sf_set = 50;
  stats.sf_clear = 5;
  stats.sd_set = 49;
  stats.sd_clear = 6;

  // the flags and events these totals give
  struct Expect {
    uint32_t total;
    bool sf, sd;
    uint32_t events;
  };
  std::vector<Expect> expects;
  bool sf = false, sd = false;
  for (uint32_t total : totals) {
    uint32_t events = 1u << kIntervalDone;
    if (!sf && total >= stats.sf_set) {
      sf = true;
      events |= 1u << kSfSet;
    } else if (sf && total <= stats.sf_clear) {
      sf = false;
      events |= 1u << kSfClear;
    }
    if (!sd && total >= stats.sd_set) {
      sd = true;
      events |= 1u << kSdSet;
    } else if (sd && total <= stats.sd_clear) {
      sd = false;
      events |= 1u << kSdClear;
    }
    expects.push_back({total, sf, sd, events});
  }

  // frame 0 is the candidate, frame 1 the first counted; an interval of two or
  // more frames takes one discarded frame with heavy errors
  uint64_t sfc = h.random() & kFieldMask;
  unsigned index = 0;
  std::vector<bool> discarded;
  auto add = [&](bool discard, const std::vector<SymbolError>& errors) {
    discarded.push_back(discard);
    FrameSpec spec;
    spec.sfc = (sfc + index++) & kFieldMask;
    spec.ponid = kPonid;
    if (discard) spec.sfc_flip = random_flips(h, 3);
    spec.errors = errors;
    bench.line.add_frame(spec);
  };
  add(false, {});
  std::vector<unsigned> all_codewords(kCodewords);
  for (unsigned i = 0; i < kCodewords; ++i) all_codewords[i] = i;
  for (size_t j = 0; j < totals.size(); ++j) {
    uint32_t left = totals[j];
    for (unsigned f = 0; f < interval; ++f) {
      bool discard = interval > 1 && f == (j % interval);
      std::vector<SymbolError> errors;
      if (discard) {
        append(errors, heavy_errors(bench, unsigned(h.random_below(kCodewords))));
        append(errors, single_bit_errors(h, {3, 4, 5}, 30, 10));
        add(true, errors);
        continue;
      }
      bool last_counted = f + 1 == interval || (f + 2 == interval && (j % interval) == interval - 1);
      uint32_t share = last_counted ? left : left / 2;
      left -= share;
      if (share >= 128) {
        // codeword 0 or 626 uncorrectable, the rest as single bits
        append(errors, heavy_errors(bench, j % 2 ? kCodewords - 1 : 0));
        share -= 128;
      }
      std::vector<unsigned> codewords;
      for (unsigned i = 0; i < kCodewords && codewords.size() * 4 < share + 4; ++i) {
        unsigned cw = unsigned(h.random_below(kCodewords));
        if (std::find(codewords.begin(), codewords.end(), cw) == codewords.end() && cw != 0 &&
            cw != kCodewords - 1) {
          codewords.push_back(cw);
        }
      }
      append(errors, single_bit_errors(h, codewords, share, 4));
      add(false, errors);
    }
  }
  add(false, {});
  add(false, {});

  bench.write_stats_config(stats);
  bench.write_sync_config(SyncConfig());
  const uint32_t enable = kStatsEvents & uint32_t(h.random());
  if (h.apb_write(kRegIrqEnable, enable)) h.fail("IRQ_ENABLE write failed");
  const auto& frames = bench.line.frames();
  h.set_watchdog(uint64_t(frames.size() + 4) * bench.words_per_frame());
  bench.serdes.start();

  // after each counted frame, half way through the next one; a discarded frame
  // is counted once its PSBd is in, so by then the next one may be counted too
  size_t reported = 0;
  for (size_t k = 1; k <= totals.size() * interval; ++k) {
    bench.run_to_word(bench.serdes.word_of(frames[k + 1].line_bit) + bench.words_per_frame() / 2);
    const size_t counted = k + (k + 1 < frames.size() && discarded[k + 1] ? 1 : 0);
    const size_t ended = std::min(counted / interval, expects.size());
    const std::string where = "after frame " + std::to_string(k) + " (" + std::to_string(ended) + " intervals)";
    if (h.apb_write(kRegSnapshot, HBL_SNAPSHOT_TAKE_MASK)) h.fail("SNAPSHOT write failed");
    uint32_t ber_last = bench.read(counter_address(kBerLast));
    uint32_t delivered = bench.read(counter_address(kFramesDelivered));
    uint32_t discarded_count = bench.read(counter_address(kFramesDiscarded));
    uint32_t status = bench.read(kRegStatsStatus);
    uint32_t irq_status = bench.read(kRegIrqStatus);
    h.run_pclk_cycles(8);
    bool irq_level = h.irq();

    const Counters& model = bench.predictor.counters();
    uint32_t want_ber = ended ? expects[ended - 1].total : 0;
    bool want_sf = ended ? expects[ended - 1].sf : false;
    bool want_sd = ended ? expects[ended - 1].sd : false;
    uint32_t want_events = 0;
    for (size_t j = reported; j < ended; ++j) want_events |= expects[j].events;
    reported = ended;
    if (model.ber_last != want_ber || bench.predictor.sf() != want_sf || bench.predictor.sd() != want_sd) {
      h.fail(where + ": stimulus and model disagree, model BER_LAST " + std::to_string(model.ber_last) +
             " sf " + std::to_string(bench.predictor.sf()) + " sd " + std::to_string(bench.predictor.sd()) +
             ", derived " + std::to_string(want_ber) + " sf " + std::to_string(want_sf) + " sd " +
             std::to_string(want_sd));
    }
    if (ber_last != want_ber) h.fail(where + ": BER_LAST " + std::to_string(ber_last) + ", expected " +
                                     std::to_string(want_ber));
    constexpr uint32_t kStatsFlags = HBL_STATS_STATUS_SF_MASK | HBL_STATS_STATUS_SD_MASK;
    uint32_t want_status = HBL_FIELD_SET(HBL_STATS_STATUS_SF, want_sf) | HBL_FIELD_SET(HBL_STATS_STATUS_SD, want_sd);
    if ((status & kStatsFlags) != want_status || (status & ~kStatsFlags)) {
      h.fail(where + ": STATS_STATUS " + hex(status) + ", expected " + hex(want_status));
    }
    if (delivered + discarded_count != counted) {
      h.fail(where + ": FRAMES_DELIVERED " + std::to_string(delivered) + " + FRAMES_DISCARDED " +
             std::to_string(discarded_count) + ", expected " + std::to_string(counted) + " frames");
    }
    if ((irq_status & kStatsEvents) != want_events) {
      h.fail(where + ": statistics events " + event_list(irq_status & kStatsEvents) + ", expected " +
             event_list(want_events));
    }
    bool want_irq = (irq_status & enable) != 0;
    if (irq_level != want_irq) {
      h.fail(where + ": irq " + std::to_string(irq_level) + " with IRQ_STATUS " + hex(irq_status) +
             " and IRQ_ENABLE " + hex(enable));
    }
    if (irq_status & kStatsEvents) h.apb_write(kRegIrqStatus, irq_status & kStatsEvents);
    if (bench.read(kRegIrqStatus) & kStatsEvents) h.fail(where + ": statistics events not cleared by W1C");
  }
  finish_without_stats_events(bench, true);
  bench.report("probe_back_ber_thresholds (interval " + std::to_string(interval) + ")");
}

// BER_INTERVAL written while intervals run: shortened below the frames already
// counted, switched off, and back on at one frame. With an interval of one
// frame, BER_LAST must hold each frame's own count from the second frame after
// the write on. The specification does not say how an interval in progress
// ends when the length changes, so the first interval after a write may have
// either length.
HBL_TEST(probe_back_interval_change) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 300);

  const unsigned kFrames = 16;
  std::vector<uint32_t> frame_errors;
  uint64_t sfc = h.random() & kFieldMask;
  for (unsigned k = 0; k < kFrames; ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    uint32_t count = 1 + unsigned(h.random_below(40));
    std::vector<unsigned> codewords;
    for (unsigned i = 0; i < 12; ++i) codewords.push_back(10 + 50 * i);
    spec.errors = single_bit_errors(h, codewords, count, 4);
    frame_errors.push_back(count);
    bench.line.add_frame(spec);
  }
  StatsConfig stats;
  stats.ber_interval = 5;
  bench.write_stats_config(stats);
  bench.write_sync_config(SyncConfig());
  const auto& frames = bench.line.frames();
  h.set_watchdog(uint64_t(kFrames + 4) * bench.words_per_frame());
  bench.serdes.start();

  auto middle_of = [&](unsigned k) {
    bench.run_to_word(bench.serdes.word_of(frames[k].line_bit) + bench.words_per_frame() / 2);
  };
  auto ber_last = [&]() {
    h.apb_write(kRegSnapshot, HBL_SNAPSHOT_TAKE_MASK);
    return bench.read(counter_address(kBerLast));
  };
  auto interval_done = [&]() {
    bool done = bench.read(kRegIrqStatus) & (1u << kIntervalDone);
    h.apb_write(kRegIrqStatus, 1u << kIntervalDone);
    return done;
  };

  // frames 1 to 3 counted, then the interval becomes 2
  middle_of(4);
  if (interval_done()) h.fail("INTERVAL_DONE after 3 frames of a 5-frame interval");
  if (h.apb_write(kRegBerInterval, 2)) h.fail("BER_INTERVAL write failed");
  unsigned done_at = 0;
  for (unsigned k = 5; k <= 7 && !done_at; ++k) {
    middle_of(k);
    if (interval_done()) done_at = k - 1;
  }
  if (!done_at) {
    h.fail("no interval ended within three frames of shortening BER_INTERVAL from 5 to 2 with 3 frames counted");
  }

  // off, then one frame
  middle_of(8);
  if (h.apb_write(kRegBerInterval, 0)) h.fail("BER_INTERVAL write failed");
  interval_done();
  middle_of(9);
  middle_of(10);
  if (interval_done()) h.fail("INTERVAL_DONE with BER_INTERVAL 0");
  if (h.apb_write(kRegBerInterval, 1)) h.fail("BER_INTERVAL write failed");
  for (unsigned k = 12; k < kFrames; ++k) {
    middle_of(k);
    uint32_t seen = ber_last();
    if (!interval_done()) h.fail("no INTERVAL_DONE for frame " + std::to_string(k - 1) + " with BER_INTERVAL 1");
    if (seen != frame_errors[k - 1]) {
      h.fail("BER_LAST " + std::to_string(seen) + " after frame " + std::to_string(k - 1) +
             " with BER_INTERVAL 1, the frame's count is " + std::to_string(frame_errors[k - 1]));
    }
  }
  finish_without_stats_events(bench, false);
  bench.report("probe_back_interval_change");
}

// APB traffic on every register while frames are delivered: reads, snapshots,
// writes to read-only registers and counters, configuration rewritten with its
// own value, IRQ_ENABLE changes. Delivery must match the model beat for beat.
// Every snapshot must be from one cycle, so with two single-bit errors in every
// codeword CORRECTED_BITS equals CORRECTED_SYMBOLS and both lie within one
// frame of FRAMES_DELIVERED. SFC pairs read across frame ends, with other
// reads between SFC_LO and SFC_HI, must be SFCs that were sent.
HBL_TEST(probe_back_apb_traffic) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 300);

  const unsigned kFrames = unsigned(h.plusarg("frames", 12));
  const uint32_t per_frame = 2 * kCodewords;
  // the SFC carries into bit 32 a few frames in
  const uint64_t first_sfc = 0xFFFFFFFFull - 3 - h.random_below(3);
  std::vector<uint64_t> sent;
  for (unsigned k = 0; k < kFrames; ++k) {
    FrameSpec spec;
    spec.sfc = first_sfc + k;
    spec.ponid = kPonid;
    for (unsigned cw = 0; cw < kCodewords; ++cw) append(spec.errors, single_bit_errors(h, {cw}, 2, 2));
    bench.line.add_frame(spec);
    sent.push_back(spec.sfc);
  }
  StatsConfig stats;
  stats.ber_interval = 3;
  stats.sd_set = 100;
  bench.write_stats_config(stats);
  const SyncConfig sync;
  bench.write_sync_config(sync);
  const auto& frames = bench.line.frames();
  h.set_watchdog(uint64_t(kFrames + 4) * bench.words_per_frame());
  bench.serdes.start();

  const std::vector<uint32_t> readable = {
      HBL_ID_OFFSET,           HBL_BUILD_OFFSET,          HBL_CDC_STATUS_OFFSET,       HBL_SYNC_CTRL_OFFSET,
      HBL_LOS_CTRL_OFFSET,     HBL_SYNC_STATUS_OFFSET,    HBL_SFC_LO_OFFSET,           HBL_SFC_HI_OFFSET,
      HBL_PONID_LO_OFFSET,     HBL_PONID_HI_OFFSET,       HBL_IRQ_STATUS_OFFSET,       HBL_IRQ_ENABLE_OFFSET,
      HBL_BER_INTERVAL_OFFSET, HBL_SF_SET_OFFSET,         HBL_SF_CLEAR_OFFSET,         HBL_SD_SET_OFFSET,
      HBL_SD_CLEAR_OFFSET,     HBL_STATS_STATUS_OFFSET,   HBL_SNAPSHOT_OFFSET,         HBL_CORRECTED_SYMBOLS_OFFSET,
      HBL_CORRECTED_BITS_OFFSET, HBL_UNCORRECTABLE_CWS_OFFSET, HBL_FRAMES_DELIVERED_OFFSET,
      HBL_FRAMES_DISCARDED_OFFSET, HBL_FRAMES_TRUNCATED_OFFSET, HBL_PSYNC_MISSED_OFFSET, HBL_SFC_HEC_FAILS_OFFSET,
      HBL_PONID_HEC_FAILS_OFFSET, HBL_SFC_JUMPS_OFFSET,    HBL_BER_LAST_OFFSET};
  const std::vector<uint32_t> read_only = {
      HBL_ID_OFFSET,           HBL_BUILD_OFFSET,          HBL_SYNC_STATUS_OFFSET,      HBL_SFC_LO_OFFSET,
      HBL_SFC_HI_OFFSET,       HBL_PONID_LO_OFFSET,       HBL_PONID_HI_OFFSET,         HBL_STATS_STATUS_OFFSET,
      HBL_CORRECTED_SYMBOLS_OFFSET, HBL_CORRECTED_BITS_OFFSET, HBL_UNCORRECTABLE_CWS_OFFSET,
      HBL_FRAMES_DELIVERED_OFFSET, HBL_FRAMES_DISCARDED_OFFSET, HBL_FRAMES_TRUNCATED_OFFSET, HBL_BER_LAST_OFFSET};
  const uint64_t end_word = bench.serdes.word_of(frames.back().line_bit + kFrameBits - 1) + 1;
  uint64_t snapshots = 0, pairs = 0;
  uint64_t last_pair = 0;
  uint32_t last_symbols = 0;
  while (bench.serdes.words_since_start() < end_word && !h.failed()) {
    uint64_t kind = h.random_below(100);
    if (kind < 35) {
      bench.read(readable[h.random_below(readable.size())]);
    } else if (kind < 50) {
      uint32_t address = read_only[h.random_below(read_only.size())];
      if (h.apb_write(address, uint32_t(h.random()))) h.fail("write to read-only " + hex(address) + " failed");
    } else if (kind < 58) {
      // configuration rewritten with the value it holds
      switch (h.random_below(5)) {
        case 0:
          h.apb_write(kRegSyncCtrl, sync.to_register());
          break;
        case 1:
          h.apb_write(kRegLosCtrl, sync.los_run);
          break;
        case 2:
          h.apb_write(kRegBerInterval, stats.ber_interval);
          break;
        case 3:
          h.apb_write(kRegSdSet, stats.sd_set);
          break;
        default:
          h.apb_write(kRegSfSet, stats.sf_set);
          break;
      }
    } else if (kind < 66) {
      h.apb_write(kRegIrqEnable, uint32_t(h.random()));
      // writing 0 clears nothing
      h.apb_write(kRegIrqStatus, 0);
    } else if (kind < 84) {
      ++snapshots;
      h.apb_write(kRegSnapshot, h.random_below(4) ? 1 : 0xFFFFFFFF);
      uint32_t symbols = bench.read(counter_address(kCorrectedSymbols));
      h.run_line_cycles(h.random_below(300));
      uint32_t delivered = bench.read(counter_address(kFramesDelivered));
      uint32_t bits = bench.read(counter_address(kCorrectedBits));
      uint32_t again = bench.read(counter_address(kCorrectedSymbols));
      std::string where = "snapshot " + std::to_string(snapshots) + ": ";
      if (again != symbols) h.fail(where + "CORRECTED_SYMBOLS changed between reads without a snapshot");
      if (bits != symbols) {
        h.fail(where + "CORRECTED_BITS " + std::to_string(bits) + ", CORRECTED_SYMBOLS " + std::to_string(symbols) +
               " with single-bit errors only");
      }
      // the next frame's first codewords may be counted before the last beat
      // of a frame leaves, and its last codeword may be counted a cycle late
      if (symbols + 2 < uint64_t(delivered) * per_frame || symbols > uint64_t(delivered + 1) * per_frame + 8) {
        h.fail(where + "CORRECTED_SYMBOLS " + std::to_string(symbols) + " with FRAMES_DELIVERED " +
               std::to_string(delivered));
      }
      if (symbols < last_symbols) h.fail(where + "CORRECTED_SYMBOLS went backwards");
      last_symbols = symbols;
    } else {
      ++pairs;
      uint32_t low = bench.read(kRegSfcLo);
      for (uint64_t i = h.random_below(3); i > 0; --i) bench.read(h.random_below(2) ? kRegPonidLo : kRegPonidHi);
      h.run_line_cycles(h.random_below(bench.words_per_frame() / 4));
      uint32_t high = bench.read(kRegSfcHi);
      uint64_t pair = (uint64_t(high) << 32) | low;
      // SFC reads 0 until the first PSBd in sync
      bool before_sync = pair == 0 && last_pair == 0;
      if (!before_sync && std::find(sent.begin(), sent.end(), pair) == sent.end()) {
        h.fail("SFC pair " + hex(pair) + " read with SFC_LO first is not an SFC that was sent");
      }
      if (pair < last_pair) h.fail("SFC pair " + hex(pair) + " after " + hex(last_pair));
      last_pair = std::max(last_pair, pair);
    }
  }
  bench.finish();
  std::printf("probe_back_apb_traffic: %llu snapshots, %llu SFC pairs\n", static_cast<unsigned long long>(snapshots),
              static_cast<unsigned long long>(pairs));
  bench.report("probe_back_apb_traffic");
}

// Line resets at chosen points of delivery (the middle of a frame, inside
// codeword 626, on the TLAST beat and just after it): no beat during or after
// the reset until a new lock, counters read 0 afterwards, and the next lock
// delivers whole frames that match a fresh model, with counters, events and
// flags that start from the reset.
HBL_TEST(probe_back_line_reset) {
  const unsigned width = unsigned(h.width());
  const unsigned rounds = unsigned(h.plusarg("rounds", 4));
  h.set_watchdog(uint64_t(rounds) * 6 * (kFrameBits / width) + 1000000);
  for (unsigned round = 0; round < rounds; ++round) {
    const std::string where = "round " + std::to_string(round) + ": ";
    const unsigned point = round % 4;
    {
      DsBench bench(h, unsigned(h.random_below(width)));
      bench.line.add_noise(uint64_t(width) * 300);
      bench.line.add_frames(4, h.random() & kFieldMask, kPonid, 3);
      StatsConfig stats;
      stats.ber_interval = 1;
      stats.sd_set = 1;
      bench.write_stats_config(stats);
      bench.write_sync_config(SyncConfig());
      // watch the stream for the reset point
      bool armed = false, reset_now = false;
      uint64_t tlast_cycle = 0;
      auto inner = h.on_line_cycle;
      h.on_line_cycle = [&](uint64_t cycle, const AxiBeat* beat, bool slip) {
        inner(cycle, beat, slip);
        if (!beat || !armed) return;
        if (point == 1 && beat->cw_index == kCodewords - 1) reset_now = true;
        if (point >= 2 && beat->last) {
          reset_now = true;
          tlast_cycle = cycle;
        }
      };
      bench.serdes.start();
      const auto& frames = bench.line.frames();
      if (point == 0) {
        bench.run_to_word(bench.serdes.word_of(frames[2].line_bit) + 1000 + h.random_below(15000));
      } else {
        bench.run_to_word(bench.serdes.word_of(frames[2].line_bit));
        armed = true;
        const uint64_t limit = h.line_cycle() + 2 * bench.words_per_frame();
        while (!reset_now && h.line_cycle() < limit) h.run_line_cycles(1);
        if (!reset_now) h.fatal(where + "the reset point never came");
        if (point == 1) h.run_line_cycles(h.random_below(bench.words_per_cw()));
        if (point == 3) h.run_line_cycles(1 + h.random_below(4));
      }
      h.set_line_reset(true);
      h.on_line_cycle = [&](uint64_t, const AxiBeat* beat, bool) {
        if (beat) h.fail(where + "beat during the line reset");
      };
      if (h.has_plusarg("verbose")) {
        std::printf("round %u: reset at cycle %llu (point %u, TLAST at %llu)\n", round,
                    static_cast<unsigned long long>(h.line_cycle()), point,
                    static_cast<unsigned long long>(tlast_cycle));
      }
      h.run_line_cycles(2 + h.random_below(50));
    }
    // a line of random words with no PSync, then the reset ends
    h.rx_source = [&h](uint64_t, uint64_t& data, bool& sd) {
      data = h.random();
      sd = true;
    };
    h.on_line_cycle = [&](uint64_t, const AxiBeat* beat, bool) {
      if (beat) h.fail(where + "beat after the line reset without a lock");
    };
    h.set_line_reset(false);
    h.run_pclk_cycles(12);
    h.run_line_cycles(50);
    for (unsigned i = 0; i < 11; ++i) {
      uint32_t value = 0;
      if (h.apb_read(counter_address(i), value)) h.fail(where + "counter read failed after the line reset");
      if (value) h.fail(where + counter_name(i) + " reads " + std::to_string(value) + " after the line reset");
    }
    uint32_t status = 0;
    h.apb_read(kRegStatsStatus, status);
    if (status) h.fail(where + "STATS_STATUS " + hex(status) + " after the line reset");
    h.run_line_cycles(500);

    // a fresh lock checked against a fresh model
    DsBench bench(h, unsigned(h.random_below(width)));
    bench.line.add_noise(uint64_t(width) * 200);
    bench.line.add_frames(3, h.random() & kFieldMask, kPonid, 2);
    StatsConfig stats;
    stats.ber_interval = 2;
    stats.sd_set = 1;
    bench.write_stats_config(stats);
    bench.write_sync_config(SyncConfig());
    bench.serdes.start();
    bench.run_past_frame(bench.line.frames().back());
    bench.finish();
    if (bench.checker.frames() != 2) h.fail(where + std::to_string(bench.checker.frames()) + " frames after re-lock");
    if (h.failed()) break;
  }
}

// W1C while UNCORRECTABLE events keep arriving: the bit comes back while the
// burst lasts, other bits cleared in the same write stay clear, the bit stays
// clear once the burst is over, and irq follows IRQ_ENABLE throughout.
HBL_TEST(probe_back_irq_w1c) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 300);
  const unsigned kFrames = 7;
  const unsigned kBurstFirst = 100, kBurstLast = 400;
  uint64_t sfc = h.random() & kFieldMask;
  for (unsigned k = 0; k < kFrames; ++k) {
    FrameSpec spec;
    // a jump in frame 3
    spec.sfc = (sfc + k + (k >= 3 ? 1000 : 0)) & kFieldMask;
    spec.ponid = kPonid;
    for (unsigned cw = kBurstFirst; cw <= kBurstLast && k >= 2; ++cw) append(spec.errors, heavy_errors(bench, cw));
    bench.line.add_frame(spec);
  }
  bench.write_sync_config(SyncConfig());
  const auto& frames = bench.line.frames();
  h.set_watchdog(uint64_t(kFrames + 4) * bench.words_per_frame());
  bench.serdes.start();

  const uint32_t uncorrectable = 1u << kUncorrectable;
  const uint32_t jump = 1u << kSfcJump;
  auto codeword_word = [&](unsigned frame, unsigned cw) {
    return bench.serdes.word_of(frames[frame].line_bit + kPsbdBits + uint64_t(cw) * kCodewordBits);
  };
  auto irq_after = [&](uint32_t enable, const std::string& where) {
    h.apb_write(kRegIrqEnable, enable);
    uint32_t status = bench.read(kRegIrqStatus);
    h.run_pclk_cycles(8);
    // with a burst running the bit may come back between the read and the
    // sample, which can only raise irq
    bool expected = (status & enable) != 0;
    if (h.irq() != expected && !(h.irq() && (enable & uncorrectable))) {
      h.fail(where + ": irq " + std::to_string(h.irq()) + " with IRQ_STATUS " + hex(status) +
             " and IRQ_ENABLE " + hex(enable));
    }
  };

  for (unsigned k = 2; k < kFrames - 1; ++k) {
    const std::string frame_text = "frame " + std::to_string(k);
    bench.run_to_word(codeword_word(k, kBurstFirst + 40));
    if (k == 3) {
      if (!(bench.read(kRegIrqStatus) & jump)) h.fail(frame_text + ": no SFC_JUMP");
    }
    for (unsigned i = 0; i < 20; ++i) {
      const std::string where = frame_text + " W1C " + std::to_string(i);
      uint32_t clear = uncorrectable | (h.random_below(2) ? kAllEvents & ~uncorrectable : 0);
      h.apb_write(kRegIrqStatus, clear);
      h.run_line_cycles(4 * bench.words_per_cw());
      uint32_t status = bench.read(kRegIrqStatus);
      if (!(status & uncorrectable)) h.fail(where + ": UNCORRECTABLE not raised again in the burst");
      if (clear != uncorrectable && (status & ~uncorrectable & kAllEvents)) {
        h.fail(where + ": IRQ_STATUS " + event_list(status) + " after clearing every bit in a burst of uncorrectable");
      }
      irq_after(h.random_below(2) ? uncorrectable : uint32_t(h.random()) & kAllEvents & ~uncorrectable, where);
    }
    // after the burst has left the decoder
    bench.run_to_word(codeword_word(k, kBurstLast + 40));
    h.apb_write(kRegIrqStatus, kAllEvents);
    h.run_line_cycles(2 * bench.words_per_cw());
    uint32_t status = bench.read(kRegIrqStatus);
    if (status & uncorrectable) h.fail(frame_text + ": UNCORRECTABLE set again after the burst");
    irq_after(uncorrectable, frame_text + " after the burst");
    irq_after(kAllEvents, frame_text + " after the burst");
    h.apb_write(kRegIrqEnable, 0);
  }
  bench.predictor.clear_events();
  h.apb_write(kRegIrqStatus, kAllEvents);
  bench.run_past_frame(frames.back());
  finish_without_stats_events(bench, true);
  bench.report("probe_back_irq_w1c");
}
