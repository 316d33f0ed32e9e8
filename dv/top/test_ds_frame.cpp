#include <cstdio>
#include <string>
#include <vector>

#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x3C3C3C3C3C3C3ull;

FrameSpec plain_frame(uint64_t sfc, uint64_t ponid) {
  FrameSpec spec;
  spec.sfc = sfc & kFieldMask;
  spec.ponid = ponid & kFieldMask;
  return spec;
}

// symbol errors that move a codeword to within `distance` symbols of another
// codeword: the difference to that codeword is a unit data symbol plus its
// parity, of which all but `distance` symbols are applied
std::vector<SymbolError> miscorrection(Harness& h, unsigned codeword, unsigned distance) {
  uint8_t word[kRsN] = {};
  unsigned index = unsigned(h.random_below(kRsK));
  word[index] = uint8_t(1 + h.random_below(255));
  rs_encode(word, word + kRsK);
  std::vector<SymbolError> errors;
  for (unsigned i = 0; i < kRsN; ++i) {
    if (word[i]) errors.push_back({codeword, i, word[i]});
  }
  // keep the data symbol so that the delivered data differs from the sent
  for (unsigned dropped = 0; dropped < distance && errors.size() > 1; ++dropped) errors.pop_back();
  return errors;
}

}  // namespace

// SFC and PON-ID structures with 0 to 3 flipped bits, SFC wraparound, real
// jumps, and discarded frames that must not cause a jump on the next one.
HBL_TEST(ds_psbd) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  const uint64_t top = kFieldMask;
  const uint64_t other_ponid = 0x0123456789ABCull;
  struct Step {
    uint64_t sfc;
    unsigned sfc_flips;
    uint64_t ponid;
    unsigned ponid_flips;
  };
  const std::vector<Step> steps = {
      {top - 2, 0, kPonid, 0},       // candidate
      {top - 1, 0, kPonid, 0},       // sync, prediction empty
      {top, 1, kPonid, 2},           // corrected structures
      {0, 2, kPonid, 1},             // wraparound, no jump
      {1, 3, kPonid, 0},             // discarded
      {2, 0, kPonid, 0},             // prediction moved through the discard: no jump
      {3, 0, kPonid, 3},             // PON-ID fails, stored one kept
      {100, 1, kPonid, 0},           // jump
      {101, 0, other_ponid, 0},      // PON-ID change
      {102, 3, other_ponid, 1},      // two discards in a row
      {103, 3, other_ponid, 0},
      {104, 2, other_ponid, 0},      // no jump
      {200, 3, other_ponid, 3},      // discarded, both fail
      {106, 0, other_ponid, 2},      // no jump
      {500, 0, kPonid, 0},           // jump and PON-ID change back
      {501, 0, kPonid, 0},
  };
  for (const Step& step : steps) {
    FrameSpec spec = plain_frame(step.sfc, step.ponid);
    spec.sfc_flip = random_flips(h, step.sfc_flips);
    spec.ponid_flip = random_flips(h, step.ponid_flips);
    bench.line.add_frame(spec);
  }
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 4000);
  bench.expect_syncs({frames[1].line_bit});

  const Counters& counters = bench.predictor.counters();
  if (counters.sfc_jumps != 2 || counters.frames_discarded != 4 || counters.ponid_hec_fails != 2) {
    h.fail("ds: stimulus did not give the intended model counts: jumps " + std::to_string(counters.sfc_jumps) +
           " discarded " + std::to_string(counters.frames_discarded) + " PON-ID fails " +
           std::to_string(counters.ponid_hec_fails));
  }
  bench.finish();
  bench.report("ds_psbd");
}

// 20 frames in sync with 16 symbol errors in every codeword: every frame
// delivered complete and equal to the model, at one decode latency.
HBL_TEST(ds_throughput) {
  const unsigned width = unsigned(h.width());
  const unsigned frame_count = unsigned(h.plusarg("frames", 20));
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(frame_count + 2, h.random() & kFieldMask, kPonid, kRsT);
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  bench.run_past_frame(frames.back());
  bench.expect_syncs({frames[1].line_bit});
  bench.finish();

  uint64_t expected_frames = frame_count + 1;
  if (bench.checker.frames() != expected_frames) {
    h.fail("ds: " + std::to_string(bench.checker.frames()) + " frames delivered, expected " +
           std::to_string(expected_frames));
  }
  if (bench.predictor.counters().corrected_symbols != uint32_t(expected_frames * kCodewords * kRsT)) {
    h.fail("ds: model corrected " + std::to_string(bench.predictor.counters().corrected_symbols) + " symbols");
  }
  bench.report("ds_throughput");
}

// Codewords with 17 to 32 symbol errors are delivered as received and
// flagged, or as the codeword they fall within 16 symbols of. Counters, the
// bit-error estimate and its flags follow the model.
HBL_TEST(ds_uncorrectable) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  FILE* dump = nullptr;
  if (h.has_plusarg("dump")) {
    std::string path = "ds_uncorrectable_" + std::to_string(width) + "_" + std::to_string(h.seed()) + ".txt";
    dump = std::fopen(path.c_str(), "w");
    if (!dump) h.fatal("cannot write " + path);
    bench.checker.set_dump(dump);
  }
  bench.line.add_noise(uint64_t(width) * 400);

  // per frame: codewords with 17 to 32 errors, with 1 to 16, miscorrections
  struct Load {
    unsigned heavy, light, miscorrected;
  };
  const std::vector<Load> loads = {{0, 0, 0},   {0, 20, 0}, {16, 0, 0}, {0, 5, 0}, {40, 40, 0}, {0, 0, 0},
                                   {0, 0, 0},   {0, 300, 0}, {2, 0, 0}, {0, 0, 0}, {0, 0, 0},  {3, 3, 2},
                                   {100, 0, 1}, {0, 0, 0},  {0, 30, 0}};
  uint64_t sfc = h.random() & kFieldMask;
  unsigned heavy_count = 0;
  for (size_t k = 0; k < loads.size(); ++k) {
    FrameSpec spec = plain_frame(sfc + k, kPonid);
    unsigned codeword = unsigned(h.random_below(kCodewords));
    auto next_codeword = [&]() { return codeword = (codeword + 1 + unsigned(h.random_below(3))) % kCodewords; };
    std::vector<bool> used(kCodewords, false);
    auto take = [&]() {
      unsigned cw = next_codeword();
      while (used[cw]) cw = next_codeword();
      used[cw] = true;
      return cw;
    };
    for (unsigned i = 0; i < loads[k].heavy; ++i) {
      unsigned errors = kRsT + 1 + (heavy_count++ % kRsT);
      auto list = random_symbol_errors(bench.line.rng(), take(), errors);
      spec.errors.insert(spec.errors.end(), list.begin(), list.end());
    }
    for (unsigned i = 0; i < loads[k].light; ++i) {
      auto list = random_symbol_errors(bench.line.rng(), take(), 1 + unsigned(h.random_below(kRsT)));
      spec.errors.insert(spec.errors.end(), list.begin(), list.end());
    }
    for (unsigned i = 0; i < loads[k].miscorrected; ++i) {
      auto list = miscorrection(h, take(), 1 + unsigned(h.random_below(kRsT)));
      spec.errors.insert(spec.errors.end(), list.begin(), list.end());
    }
    bench.line.add_frame(spec);
  }

  // two-frame intervals, thresholds that the loads above cross both ways
  StatsConfig stats;
  stats.ber_interval = 2;
  stats.sf_set = 3000;
  stats.sf_clear = 200;
  stats.sd_set = 1000;
  stats.sd_clear = 100;
  bench.write_stats_config(stats);
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  bench.run_past_frame(frames.back());
  bench.expect_syncs({frames[1].line_bit});
  bench.finish();
  if (dump) std::fclose(dump);

  const Counters& counters = bench.predictor.counters();
  uint32_t mask = bench.predictor.event_mask();
  std::printf("ds_uncorrectable: model %u uncorrectable, %u corrected symbols, BER_LAST %u, events %s\n",
              counters.uncorrectable_cws, counters.corrected_symbols, counters.ber_last, event_list(mask).c_str());
  const uint32_t wanted = (1u << kSfSet) | (1u << kSfClear) | (1u << kSdSet) | (1u << kSdClear) |
                          (1u << kIntervalDone) | (1u << kUncorrectable);
  if ((mask & wanted) != wanted) h.fail("ds: stimulus did not reach every statistics event: " + event_list(mask));
  bench.report("ds_uncorrectable");
}
