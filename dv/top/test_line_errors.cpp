#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "ds_checker.h"
#include "harness.h"

using namespace ds;

namespace {

constexpr uint64_t kPonid = 0x4B4B4B4B4B4B4ull;

const char* loss_name(Serdes::Loss kind) {
  switch (kind) {
    case Serdes::Loss::kSdLow:
      return "sd-low";
    case Serdes::Loss::kFlat:
      return "flat";
    default:
      return "sd-low-flat";
  }
}

// PSync, HEC and jump counters against the model, at a time when no PSBd is
// being checked
void check_sync_counters(DsBench& bench, const std::string& where) {
  Harness& h = bench.h;
  if (h.apb_write(kRegSnapshot, HBL_SNAPSHOT_TAKE_MASK)) h.fail("ds: SNAPSHOT write failed");
  const Counters& model = bench.predictor.counters();
  const uint32_t seen[4] = {bench.read(HBL_PSYNC_MISSED_OFFSET), bench.read(HBL_SFC_HEC_FAILS_OFFSET),
                            bench.read(HBL_PONID_HEC_FAILS_OFFSET), bench.read(HBL_SFC_JUMPS_OFFSET)};
  const uint32_t expected[4] = {model.psync_missed, model.sfc_hec_fails, model.ponid_hec_fails, model.sfc_jumps};
  for (unsigned i = 0; i < 4; ++i) {
    if (seen[i] != expected[i]) {
      h.fail("ds: counter " + std::string(counter_name(6 + i)) + " reads " + std::to_string(seen[i]) + ", model " +
             std::to_string(expected[i]) + " " + where);
    }
  }
}

}  // namespace

// A line with random bit errors from the deserializer, bursts of random bits
// and losses of signal of every kind at random words, in internal
// (+compat=0) or compatibility mode (+compat=1). The errors fall anywhere in
// the frame, the PSync and PSBd included, and sd-low losses move the frame to
// a new bit offset. Every beat, counter, event, the PSBd registers and the
// bit-error flags are checked against the model, which sees the same words.
HBL_TEST(ds_line_errors) {
  const unsigned width = unsigned(h.width());
  const unsigned frame_count = unsigned(h.plusarg("frames", 8));
  const bool compat = h.plusarg("compat", 0) != 0;
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.serdes.set_slip_latency(unsigned(1 + h.random_below(16)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(frame_count, h.random() & kFieldMask, kPonid);
  const uint64_t total_words = bench.line.bits().size() / width;
  const uint64_t frame_words = bench.words_per_frame();

  // bit errors at 1e-6 to 3e-4, drawn log-uniform
  const double rate = 1e-6 * std::pow(300.0, double(h.random_below(1000)) / 1000.0);
  bench.serdes.set_bit_error_rate(rate);

  // bursts: short ones that a codeword corrects, long ones that it cannot
  const unsigned bursts = 5 * frame_count;
  unsigned long_bursts = 0;
  for (unsigned i = 0; i < bursts; ++i) {
    const bool long_burst = h.random_below(5) == 0;
    const unsigned length = long_burst ? 136 + unsigned(h.random_below(264)) : 1 + unsigned(h.random_below(128));
    long_bursts += long_burst;
    bench.serdes.add_burst(h.random_below(total_words), unsigned(h.random_below(width)), length);
  }

  // bursts aimed at the PSync, SFC and PON-ID structures of later frames, and
  // at three PSyncs in a row for a loss of frame; slips and drops can move a
  // frame by less than a word before its burst arrives
  const auto& frames = bench.line.frames();
  unsigned aimed = 0;
  auto aim = [&](const TxFrame& frame, unsigned structure, unsigned length) {
    const uint64_t bit = frame.line_bit + 64 * structure + h.random_below(64);
    bench.serdes.add_burst(bench.serdes.word_of(bit), bench.serdes.offset_of(bit), length);
    ++aimed;
  };
  for (unsigned k = 2; k < frame_count; ++k) {
    if (h.random_below(3) == 0) aim(frames[k], 1 + unsigned(h.random_below(2)), 4 + unsigned(h.random_below(44)));
    if (h.random_below(6) == 0) aim(frames[k], 0, 8 + unsigned(h.random_below(56)));
  }
  if (frame_count > 6 && h.random_below(3) == 0) {
    const unsigned first = 2 + unsigned(h.random_below(frame_count - 5));
    for (unsigned k = first; k < first + 3; ++k) aim(frames[k], 0, 128);
  }

  // losses after the first lock, each kind with lengths on both sides of the
  // transition-free run that raises loss of signal
  SyncConfig config;
  config.compat = compat;
  config.psync_dist = unsigned(h.random_below(h.max_psync_dist() + 1));
  const unsigned losses = 1 + unsigned(h.random_below(3));
  std::string loss_text;
  for (unsigned i = 0; i < losses; ++i) {
    const uint64_t from = 2 * frame_words + h.random_below(total_words - 3 * frame_words);
    const unsigned pick = unsigned(h.random_below(3));
    const Serdes::Loss kind = pick == 0 ? Serdes::Loss::kSdLow : pick == 1 ? Serdes::Loss::kFlat
                                                                           : Serdes::Loss::kSdLowFlat;
    const uint64_t count = kind == Serdes::Loss::kFlat ? 1 + h.random_below(2 * config.los_run)
                                                       : 1 + h.random_below(3000);
    bench.serdes.add_loss(from, count, kind, h.random_below(2) != 0);
    if (kind != Serdes::Loss::kFlat) bench.serdes.add_drop(from + 1, unsigned(h.random_below(width)));
    loss_text += std::string(loss_text.empty() ? "" : ", ") + loss_name(kind) + " " + std::to_string(count) +
                 " words at " + std::to_string(from);
  }

  // thresholds around the expected count, so that the flags can move
  StatsConfig stats;
  stats.ber_interval = 1 + unsigned(h.random_below(3));
  const double expected = rate * double(kFrameBits) * stats.ber_interval;
  stats.sd_set = uint32_t(expected / 2) + 1;
  stats.sd_clear = uint32_t(expected / 4);
  stats.sf_set = uint32_t(expected * 2) + 1;
  stats.sf_clear = uint32_t(expected);
  bench.write_stats_config(stats);
  bench.write_sync_config(config);
  bench.serdes.start();

  // the PSBd counters halfway through every frame, so that a difference shows
  // in the frame that caused it
  for (size_t k = 1; k < frames.size(); ++k) {
    bench.run_to_word(bench.serdes.word_of(frames[k].line_bit + kFrameBits / 2));
    check_sync_counters(bench, "halfway through frame " + std::to_string(k));
  }

  bench.run_past_frame(frames.back());
  bench.finish();

  const Counters& counters = bench.predictor.counters();
  std::printf("ds_line_errors: %s mode, bit error rate %.2e, %u bursts (%u long, %u aimed at the PSBd), PSync "
              "distance %u, losses: %s\n",
              compat ? "compatibility" : "internal", rate, bursts, long_bursts, aimed, config.psync_dist,
              loss_text.c_str());
  std::printf("ds_line_errors: model %u corrected symbols, %u corrected bits, %u uncorrectable, %u discarded, "
              "%u truncated, %u PSyncs missed, %u PON-ID HEC fails, events %s\n",
              counters.corrected_symbols, counters.corrected_bits, counters.uncorrectable_cws,
              counters.frames_discarded, counters.frames_truncated, counters.psync_missed, counters.ponid_hec_fails,
              event_list(bench.predictor.event_mask()).c_str());
  if (bench.checker.frames() == 0) h.fail("ds: no frame delivered in " + std::to_string(frame_count) + " frames");
  if (counters.corrected_bits == 0) h.fail("ds: the model corrected no bit, so the errors did not reach a codeword");
  bench.report("ds_line_errors");
}

// APB resets alone while frames with correctable errors are delivered, half
// of them with a read in flight: delivery carries on undisturbed, the first
// access, in the first pclk cycle after each reset ends, reads SYNC_STATUS in
// sync, and every beat, counter, event and register matches the model.
HBL_TEST(ds_apb_reset) {
  const unsigned width = unsigned(h.width());
  const unsigned frame_count = unsigned(h.plusarg("frames", 6));
  DsBench bench(h, unsigned(h.random_below(width)));
  bench.line.add_noise(uint64_t(width) * 400);
  bench.line.add_frames(frame_count, h.random() & kFieldMask, kPonid, 1 + unsigned(h.random_below(kRsT)));
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();

  const auto& frames = bench.line.frames();
  const uint64_t frame_words = bench.words_per_frame();
  unsigned resets = 0;
  for (unsigned k = 2; k < frame_count; ++k) {
    const std::string where = "APB reset in frame " + std::to_string(k);
    bench.run_to_word(bench.serdes.word_of(frames[k].line_bit) + h.random_below(frame_words - 64));
    if (h.random_below(2)) {
      h.apb_start(false, kRegSfcLo, 0);
      h.run_pclk_cycles(h.random_below(4));
    }
    h.set_apb_reset(true);
    h.run_pclk_cycles(1 + h.random_below(50));
    h.set_apb_reset(false);
    bench.expect_sync_status(2, -1, false, where + ", first access");
    ++resets;
  }

  bench.run_past_frame(frames.back());
  bench.expect_syncs({frames[1].line_bit});
  bench.finish();
  if (bench.checker.frames() != frame_count - 1) {
    h.fail("ds: " + std::to_string(bench.checker.frames()) + " frames delivered across " + std::to_string(resets) +
           " APB resets, expected " + std::to_string(frame_count - 1));
  }
  bench.report("ds_apb_reset");
}

// Loss of signal in sync from each word that carries a bit of an expected
// PSync, and from the word after it, at a bit offset that spreads the PSync
// over two or three words. The PSync counter, the events and the relock
// follow the model.
HBL_TEST(ds_los_at_psync) {
  const unsigned width = unsigned(h.width());
  DsBench bench(h, 1 + unsigned(h.random_below(width - 1)));
  bench.line.add_noise(uint64_t(width) * 400);
  const unsigned cases = 4;
  bench.line.add_frames(3 * cases + 3, h.random() & kFieldMask, kPonid);
  bench.write_sync_config(SyncConfig());
  bench.serdes.start();

  // frame 1 confirms sync; each case loses frame f, relocks on f + 1 and f + 2
  const auto& frames = bench.line.frames();
  std::vector<uint64_t> syncs = {frames[1].line_bit};
  for (unsigned c = 0; c < cases; ++c) {
    const TxFrame& lost = frames[2 + 3 * c];
    const uint64_t first = bench.serdes.word_of(lost.line_bit);
    const uint64_t last = bench.serdes.word_of(lost.line_bit + 63);
    const std::string where = "with the loss from word " + std::to_string(c) + " of the PSync (words " +
                              std::to_string(first) + " to " + std::to_string(last) + ", offset " +
                              std::to_string(bench.serdes.offset_of(lost.line_bit)) + ")";
    bench.serdes.add_loss(first + c, 300, Serdes::Loss::kSdLow);
    bench.run_to_word(first + c + 400);
    bench.expect_sync_status(0, -1, false, where);
    check_sync_counters(bench, where);
    syncs.push_back(frames[4 + 3 * c].line_bit);
    bench.run_to_word(bench.serdes.word_of(frames[4 + 3 * c].line_bit) + 1000);
  }
  bench.run_past_frame(frames.back());
  bench.expect_syncs(syncs);
  bench.finish();
  bench.report("ds_los_at_psync");
}
