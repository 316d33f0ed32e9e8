#include <string>
#include <vector>

#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x35A0C3F00F3CAull;
constexpr unsigned kMissing = 20;

// PSync patterns written over the received words at chosen line bits, after
// the SerDes, so that the block and the model see the same bits
class Implants {
 public:
  explicit Implants(DsBench& bench) : bench_(bench) {
    bench.h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) {
      RxWord word = bench_.serdes.next(cycle);
      apply(word);
      data = word.data;
      sd = word.sd;
      bench_.predictor.push(word);
    };
  }

  void add(int64_t line_bit, uint64_t flips) { spans_.push_back({line_bit, kPsync ^ flips}); }

 private:
  struct Span {
    int64_t line_bit;
    uint64_t pattern;
  };

  void apply(RxWord& word) const {
    if (word.line_bit == kNoLine) return;
    const int width = bench_.width();
    for (const Span& span : spans_) {
      for (int i = 0; i < width; ++i) {
        int64_t bit = word.line_bit + i - span.line_bit;
        if (bit < 0 || bit >= 64) continue;
        uint64_t mask = uint64_t(1) << (width - 1 - i);
        if ((span.pattern >> (63 - bit)) & 1) {
          word.data |= mask;
        } else {
          word.data &= ~mask;
        }
      }
    }
  }

  DsBench& bench_;
  std::vector<Span> spans_;
};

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

// SYNC_CTRL written in pre-sync, and in sync before a loss of frame whose
// word already holds the next candidate. The mode and distance stay those of
// the last hunt word until the block hunts again, and the counts are taken
// when sync is lost.
HBL_TEST(sync_ctrl) {
  const unsigned width = unsigned(h.width());
  // the PSync ends on the last bit of a word, so that a match a few bits
  // later still falls in the word in which sync is lost
  const unsigned offset = 1;
  const unsigned shift = unsigned(1 + h.random_below(width - 2));
  const unsigned final_offset = unsigned(h.random_below(width));
  DsBench bench(h, offset);
  Implants implants(bench);
  bench.line.add_noise(uint64_t(width) * 400);

  // psync flips per frame, kMissing for a missing PSync
  const std::vector<unsigned> flips = {kMissing, 0, 2, 2, kMissing, kMissing, kMissing, kMissing,
                                       kMissing, kMissing, kMissing, 0, 0, 1, 0, 0, 0};
  uint64_t sfc = h.random() & kFieldMask;
  for (size_t k = 0; k < flips.size(); ++k) {
    FrameSpec spec;
    spec.sfc = (sfc + k) & kFieldMask;
    spec.ponid = kPonid;
    spec.psync_flip = random_flips(h, flips[k]);
    if (k == 0) spec.decoys.push_back({kPsbdBits + h.random_below(kFrameBits / 4), 0});
    bench.line.add_frame(spec);
  }
  const auto& frames = bench.line.frames();

  // the second lock: shifted PSyncs from the frame whose missing PSync ends
  // the first, two bits off, two bits off, then exact
  const std::vector<unsigned> implant_flips = {2, 2, 0, 0, 0};
  for (size_t i = 0; i < implant_flips.size(); ++i) {
    implants.add(int64_t(frames[6 + i].line_bit + shift), random_flips(h, implant_flips[i]));
  }

  SyncConfig first;
  bench.write_sync_config(first);
  h.set_watchdog(uint64_t(frames.size() + 4) * bench.words_per_frame());
  bench.serdes.start();

  // pre-sync on the decoy: a new distance and confirm count are held, so the
  // true PSync pair two bits off still locks at once
  bench.run_to_word(mid_frame(bench, frames[0]));
  bench.expect_sync_status(1, -1, false, "after the decoy");
  SyncConfig presync;
  presync.psync_dist = 0;
  presync.confirm_count = 3;
  presync.loss_count = 1;
  bench.write_sync_config(presync);
  bench.run_to_word(mid_frame(bench, frames[2]));
  bench.expect_sync_status(2, int(offset), false, "after a PSync two bits off, written in pre-sync");
  bench.run_to_word(mid_frame(bench, frames[3]));
  bench.expect_sync_status(2, int(offset), false, "after a second PSync two bits off");
  check_events(bench, "after the first lock");

  // in sync: three missing PSyncs end it under the held loss count, and the
  // shifted PSync in that word starts a candidate under the held distance
  SyncConfig in_sync;
  in_sync.psync_dist = 1;
  in_sync.confirm_count = 2;
  in_sync.loss_count = 2;
  bench.write_sync_config(in_sync);
  bench.run_to_word(mid_frame(bench, frames[5]));
  bench.expect_sync_status(2, int(offset), false, "after two missing PSyncs");
  bench.run_to_word(mid_frame(bench, frames[6]));
  bench.expect_sync_status(1, -1, false, "after the loss of frame");
  check_events(bench, "after the loss of frame");
  bench.run_to_word(mid_frame(bench, frames[7]));
  bench.expect_sync_status(1, -1, false, "after one confirmation of two");
  bench.run_to_word(mid_frame(bench, frames[8]));
  bench.expect_sync_status(2, int(offset + shift), false, "after the relock");
  bench.run_to_word(mid_frame(bench, frames[10]));
  bench.expect_sync_status(2, int(offset + shift), false, "in the relock");
  check_events(bench, "in the relock");

  // after a loss of signal every value of the last write applies
  uint64_t cut = bench.serdes.word_of(frames[10].line_bit) + bench.words_per_frame() / 2 + 1000;
  bench.serdes.add_loss(cut, bench.serdes.word_of(frames[11].line_bit) - 300 - cut, Serdes::Loss::kSdLow);
  bench.serdes.add_drop(cut + 4, (bench.serdes.offset_of(frames[11].line_bit) + width - final_offset) % width);
  bench.run_to_word(mid_frame(bench, frames[12]));
  bench.expect_sync_status(1, -1, false, "with one confirmation of two after the loss of signal");
  bench.run_to_word(mid_frame(bench, frames[13]));
  bench.expect_sync_status(2, int(final_offset), false, "after a second confirmation one bit off");
  bench.run_to_word(bench.serdes.word_of(frames.back().line_bit) + 3000);

  bench.expect_syncs({frames[2].line_bit, frames[8].line_bit + shift, frames[13].line_bit});
  bench.finish();
  bench.report("sync_ctrl");
}
