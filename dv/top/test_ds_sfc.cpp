#include <string>
#include <vector>

#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x2D2D2D2D2D2D2ull;

}  // namespace

// A backward SFC jump in sync, after a wraparound and a forward jump: each
// jump is accepted and raised, and the prediction follows the new SFC.
HBL_TEST(ds_sfc_backward) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);

  const uint64_t top = kFieldMask;
  const std::vector<uint64_t> sfcs = {
      top - 2,  // candidate
      top - 1,  // sync
      top,
      0,        // wraparound, no jump
      1,
      4000,     // forward jump
      4001,
      2500,     // backward jump
      2501,
      2502,
  };
  for (uint64_t sfc : sfcs) {
    FrameSpec spec;
    spec.sfc = sfc & kFieldMask;
    spec.ponid = kPonid;
    bench.line.add_frame(spec);
  }
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();
  const auto& frames = bench.line.frames();
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 4000);
  bench.expect_syncs({frames[1].line_bit});

  const Counters& counters = bench.predictor.counters();
  if (counters.sfc_jumps != 2 || counters.frames_discarded != 0) {
    h.fail("ds: stimulus did not give the intended model counts: jumps " + std::to_string(counters.sfc_jumps) +
           " discarded " + std::to_string(counters.frames_discarded));
  }
  bench.finish();
  bench.report("ds_sfc_backward");
}
