#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "cover_points.h"
#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x15A5A5A5A5A5Aull;

uint64_t first_word_of_codeword(DsBench& bench, const TxFrame& frame, unsigned codeword) {
  return bench.serdes.word_of(frame.line_bit + kPsbdBits + uint64_t(codeword) * kCodewordBits);
}

}  // namespace

// Loss of frame after loss_count missing PSyncs, loss of signal from rx_sd and
// from a run without transitions, in sync and in pre-sync, and relock after
// each. The transition check is then switched off and loss_count set to 1.
HBL_TEST(ds_lof_los) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  // PSyncs missing in frames 2, 4, 5, 7, 8, 9 (loss of frame at 9) and 26
  const std::vector<unsigned> missing = {2, 4, 5, 7, 8, 9, 26};
  const unsigned kFrames = 30;
  uint64_t sfc = h.random() & kFieldMask;
  for (unsigned k = 0; k < kFrames; ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    if (std::find(missing.begin(), missing.end(), k) != missing.end()) spec.psync_flip = random_flips(h, 20);
    bench.line.add_frame(spec);
  }
  const auto& frames = bench.line.frames();
  auto frame_word = [&](unsigned k) { return bench.serdes.word_of(frames[k].line_bit); };

  SyncConfig config;
  bench.write_sync_config(config);
  bench.serdes.start();

  // loss of frame
  bench.run_to_word(frame_word(8) + 2000);
  bench.expect_sync_status(2, -1, false, "with two PSyncs missing");
  bench.run_to_word(frame_word(9) + 2000);
  bench.expect_sync_status(0, -1, false, "after loss of frame");

  // rx_sd low for 500 words in frame 12, in sync
  uint64_t cut = frame_word(12) + 3000 + h.random_below(5000);
  bench.serdes.add_loss(cut, 500, Serdes::Loss::kSdLow);
  bench.run_to_word(cut + 10);
  bench.expect_sync_status(0, -1, true, "with rx_sd low");
  bench.run_to_word(cut + 600);
  bench.expect_sync_status(0, -1, false, "after rx_sd returns");

  // 200 words of zeros in frame 15: lost at the 64th word without a transition
  cut = frame_word(15) + 3000 + h.random_below(5000);
  bench.serdes.add_loss(cut, 200, Serdes::Loss::kFlat, false);
  bench.run_to_word(cut + 40);
  bench.expect_sync_status(2, -1, false, "40 words into a run without transitions");
  bench.run_to_word(cut + 100);
  bench.expect_sync_status(0, -1, true, "100 words into a run without transitions");

  // in pre-sync: a loss in frame 18 ends the lock, a second one between the
  // candidate of frame 19 and frame 20 drops the candidate
  cut = frame_word(18) + 3000;
  bench.serdes.add_loss(cut, 100, Serdes::Loss::kSdLow);
  cut = frame_word(19) + 3000;
  bench.serdes.add_loss(cut, 100, Serdes::Loss::kSdLow);
  bench.run_to_word(cut - 10);
  bench.expect_sync_status(1, -1, false, "with the candidate of frame 19");
  bench.run_to_word(cut + 200);
  bench.expect_sync_status(0, -1, false, "after the loss that dropped the candidate");

  // transition check off and loss_count 1, written during a loss in frame 22
  cut = frame_word(22) + 4000;
  bench.serdes.add_loss(cut, frame_word(23) - 300 - cut, Serdes::Loss::kSdLow);
  bench.run_to_word(cut + 10);
  config.los_run = 0;
  config.loss_count = 1;
  bench.write_sync_config(config);

  // 200 flat words in frame 25 only corrupt codewords, the missing PSync of
  // frame 26 ends the lock at once
  cut = frame_word(25) + 3000;
  bench.serdes.add_loss(cut, 200, Serdes::Loss::kFlat, true);
  bench.run_to_word(cut + 150);
  bench.expect_sync_status(2, -1, false, "in a flat run with los_run 0");
  bench.run_to_word(frame_word(26) + 100);
  bench.expect_sync_status(0, -1, false, "after one missing PSync with loss_count 1");
  bench.run_to_word(frame_word(29) + 3000);

  std::vector<uint64_t> expected;
  for (unsigned k : {1u, 11u, 14u, 17u, 21u, 24u, 28u}) expected.push_back(frames[k].line_bit);
  bench.expect_syncs(expected);
  bench.finish();
  bench.report("ds_lof_los");
}

// Loss of signal at every word position of a codeword, at a new random bit
// offset each time: TLAST and truncated on the last complete codeword, no
// part of the codeword in which the signal was lost.
HBL_TEST(ds_truncation) {
  const unsigned width = unsigned(h.width());
  const unsigned cw_words = kCodewordBits / width;
  // one position more than a codeword's words: at an offset other than 0 a
  // codeword touches cw_words + 1 words
  const unsigned first = unsigned(h.plusarg("first_position", 0));
  const unsigned count = std::min(unsigned(h.plusarg("positions", cw_words + 1)), cw_words + 1 - first);

  // the loss must end before the next PSync, so it comes no later than this
  const unsigned kLastCut = kCodewords - 27;
  struct Cut {
    unsigned codeword;  // codeword in which the signal is lost
    unsigned position;  // word of that codeword, counted from its first word
    bool flat;
    bool psbd;
  };
  std::vector<Cut> plan;
  for (unsigned p = first; p < first + count; ++p) {
    bool flat = h.random_below(4) == 0;
    // a flat run starts 64 words ahead of the loss and must spare the PSync
    unsigned low = flat ? 5 : 1;
    plan.push_back({low + unsigned(h.random_below(kLastCut - low)), p, flat, false});
  }
  // losses in the PSBd and in codeword 0 deliver nothing
  if (first == 0) {
    plan.push_back({0, 0, false, true});
    plan.push_back({0, unsigned(h.random_below(cw_words)), false, false});
    plan.push_back({kLastCut, cw_words - 1, false, false});
  }

  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(unsigned(2 * plan.size() + 1), h.random() & kFieldMask, kPonid);
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();

  const auto& frames = bench.line.frames();
  std::vector<uint64_t> expected;
  for (size_t k = 0; k < plan.size(); ++k) {
    const TxFrame& confirm = frames[2 * k + 1];
    const TxFrame& next = frames[2 * k + 2];
    expected.push_back(confirm.line_bit);
    uint64_t cut = first_word_of_codeword(bench, confirm, plan[k].codeword) + plan[k].position;
    if (plan[k].psbd) cut = bench.serdes.word_of(confirm.line_bit + kPsbdBits - 1);
    uint64_t until = bench.serdes.word_of(next.line_bit) - 300;
    if (plan[k].flat) {
      // the run completes los_run words later, so start it that much earlier
      uint64_t start = cut > 64 ? cut - 64 : 0;
      bench.serdes.add_loss(start, until - start, Serdes::Loss::kFlat, h.random_below(2));
    } else {
      bench.serdes.add_loss(cut, until - cut, Serdes::Loss::kSdLow);
    }
    bench.serdes.add_drop(cut + 4, unsigned(h.random_below(width)));
    if (h.has_plusarg("verbose")) {
      std::printf("segment %zu: codeword %u word %u%s%s, loss at word %llu\n", k, plan[k].codeword, plan[k].position,
                  plan[k].flat ? " flat" : "", plan[k].psbd ? " psbd" : "", static_cast<unsigned long long>(cut));
    }
    bench.run_to_word(cut + 10);
  }
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 2000);
  bench.expect_syncs(expected);
  bench.finish();
  if (!h.failed()) {
    for (const Cut& cut : plan)
      if (!cut.psbd) cover::hit("ds.loss_w" + std::to_string(width) + "_cw_word_" + std::to_string(cut.position));
  }
  bench.report("ds_truncation");
}
