#include <algorithm>
#include <chrono>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "us_env.h"

using namespace us;

namespace {

uint64_t random_flips(std::mt19937_64& rng, unsigned count) {
  uint64_t mask = 0;
  while (unsigned(__builtin_popcountll(mask)) < count) mask |= uint64_t(1) << (rng() % 64);
  return mask;
}

bool hec_fails(uint64_t field, uint64_t flip) { return !hec_decode(hec_encode(field) ^ flip).valid; }

const FrameArrival* find_frame(const UsEnv& env, uint64_t index) {
  for (const FrameArrival& frame : env.frames()) {
    if (frame.index == index) return &frame;
  }
  return nullptr;
}

// spacing in words after a burst so that the next one passes the checks
unsigned clear_words(const UsEnv& env, const UsGrant& grant) {
  const UsConfig& config = env.config();
  const uint64_t bits = us_burst_bits(grant, config.profiles[grant.profile % 8]) + config.lead + config.lag;
  return std::max(unsigned(bits / kUsWordBits) + 2, kMinSpacingWords * env.build().width / kUsWordBits);
}

// what a grant aimed at the frame table must get
enum class Aim { kBadFrame, kFound };

struct AimedGrant {
  Aim aim;
  bool discarded_frame;
  std::string what;
};

}  // namespace

// A downstream line with symbol errors that the RS decoder corrects, a few
// uncorrectable codewords, bursts of random bits in the codewords, PSBd
// structures with corrected bit errors, and frames whose SFC fails HEC, so
// that they are discarded and hold a place in the frame table without timing.
// Random grants are given on every frame, those of a discarded frame among
// them. On frames that leave the grant queue empty, single grants are aimed
// at the frame not yet received, the frame just dropped from the table, the
// oldest frame in it and the last discarded frame. Every verdict, outcome and
// transmit bit is checked against the model, and the HEC counters at the end.
HBL_TEST(us_line_errors) {
  const auto started = std::chrono::steady_clock::now();
  UsEnv env(h);
  const UsBuild& build = env.build();
  const unsigned frame_count = unsigned(h.plusarg("frames", 16));
  const unsigned per_frame = unsigned(h.plusarg("per_frame", 16));
  const unsigned table_frames = build.table_frames();
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_packet_chooser([&env](const UsGrant& grant) { return env.random_packet(grant, 2, 2, 1); });

  // discarded frames from the fourth frame in sync on: one alone, then a
  // pair or another one within the table's reach
  std::set<uint64_t> discarded;
  const uint64_t first_discard = 5 + h.random_below(3);
  discarded.insert(first_discard);
  const uint64_t second_discard = first_discard + 1 + h.random_below(table_frames + 1);
  if (second_discard + 3 < frame_count) discarded.insert(second_discard);
  if (h.random_below(2) != 0 && second_discard + 4 < frame_count) discarded.insert(second_discard + 1);

  // errors of every frame, from a generator of their own so that they do not
  // depend on when the line asks for a frame
  std::mt19937_64 error_rng(h.random());
  unsigned symbol_errors = 0;
  unsigned uncorrectable = 0;
  auto frame_errors = [&](uint64_t index, FrameSpec& spec) {
    const unsigned codewords = 20 + unsigned(error_rng() % 40);
    std::set<unsigned> used;
    for (unsigned i = 0; i < codewords; ++i) {
      const unsigned codeword = unsigned(error_rng() % kCodewords);
      if (!used.insert(codeword).second) continue;
      const bool beyond = i == 0 && error_rng() % 3 == 0;
      const unsigned count = beyond ? kRsT + 1 + unsigned(error_rng() % 4) : 1 + unsigned(error_rng() % kRsT);
      const std::vector<SymbolError> errors = random_symbol_errors(error_rng, codeword, count);
      spec.errors.insert(spec.errors.end(), errors.begin(), errors.end());
      if (beyond) {
        ++uncorrectable;
      } else {
        symbol_errors += count;
      }
    }
    if (discarded.count(index)) {
      spec.sfc_flip = random_flips(error_rng, 3);
    } else if (error_rng() % 4 == 0) {
      spec.sfc_flip = random_flips(error_rng, 1 + unsigned(error_rng() % 2));
    }
    if (error_rng() % 4 == 0) spec.ponid_flip = random_flips(error_rng, 1 + unsigned(error_rng() % 3));
  };

  // registers: a short delay, so that the grants of a frame are issued
  // before the next one arrives
  env.set_laser(unsigned(h.random_below(300)), unsigned(h.random_below(300)));
  env.set_issue_lead(uint32_t(8192 + h.random_below(8192)));
  env.set_profile_count(1 + uint32_t(h.random_below(build.profiles)));
  env.set_eq_delay(uint32_t(h.random_below(kFrameBits / 8)));
  env.set_response_time(uint32_t(h.random_below(1u << 18)));
  env.set_profiles(random_profiles(h, build.profiles, 6));
  const bool compat = h.random_below(2) != 0;
  const unsigned phase = unsigned(h.random_below(4));
  env.start_model_line(unsigned(h.random_below(build.width)), compat, h.random() & kFieldMask, phase,
                       frame_errors);

  // bursts of random bits, short ones that a codeword can correct and a few
  // longer ones, all clear of the PSBd
  unsigned bursts = 0;
  for (uint64_t index = 0; index < frame_count; ++index) {
    for (unsigned i = 0; i < 4; ++i) {
      const unsigned length = h.random_below(5) == 0 ? 136 + unsigned(h.random_below(264))
                                                     : 1 + unsigned(h.random_below(128));
      const uint64_t bit = kPsbdBits + h.random_below(kFrameBits - kPsbdBits - length);
      env.add_line_burst(index, bit, length);
      ++bursts;
    }
  }
  env.set_enable(true);
  env.lock();

  const UsConfig& config = env.config();
  std::map<uint64_t, AimedGrant> aimed;  // by seed
  unsigned aimed_frames = 0;
  uint64_t last_discarded = UINT64_MAX;
  for (uint64_t index = env.newest_frame()->index + 1; index < frame_count; ++index) {
    env.run_to_frame(index, kTableSettle + 40);
    const FrameArrival frame = *find_frame(env, index);
    if (!frame.in_sync) h.fail("us: stimulus: frame " + std::to_string(index) + " not in sync");
    if (frame.sfc_failed) last_discarded = index;

    // aimed grants, checked at once while the queue is empty
    const uint64_t settle_limit = frame.psync_edge + env.frame_edges() / 4;
    while ((env.unanswered() > 0 || env.unsent() > 0) && env.edge() < settle_limit) h.run_line_cycles(16);
    if (env.unanswered() == 0 && env.unsent() == 0) {
      ++aimed_frames;
      auto aim = [&](const FrameArrival& target, Aim expected, const std::string& what) {
        const UsGrant grant = env.make_grant(target, unsigned(h.random_below(build.frame_words())),
                                             1 + unsigned(h.random_below(64)),
                                             unsigned(h.random_below(config.profile_count)), h.random_below(2) != 0);
        aimed[grant.seed] = {expected, target.sfc_failed, what + " (frame " + std::to_string(target.index) + ")"};
        env.submit(grant);
      };
      FrameArrival next = frame;
      next.index = index + 1;
      next.sfc = (frame.sfc + 1) & kFieldMask;
      aim(next, Aim::kBadFrame, "frame not yet received");
      if (const FrameArrival* evicted = find_frame(env, index - table_frames)) {
        aim(*evicted, Aim::kBadFrame, "frame just dropped from the table");
      }
      if (const FrameArrival* oldest = find_frame(env, index - (table_frames - 1))) {
        const bool found = oldest->in_sync && !oldest->sfc_failed;
        aim(*oldest, found ? Aim::kFound : Aim::kBadFrame, "oldest frame in the table");
      }
      if (last_discarded != UINT64_MAX && index - last_discarded < table_frames + 2) {
        aim(*find_frame(env, last_discarded), Aim::kBadFrame, "discarded frame");
      }
      while ((env.unanswered() > 0 || env.unsent() > 0) && env.edge() < settle_limit + 2000) {
        h.run_line_cycles(16);
      }
    }

    // random grants on the frame, ending where their bursts are issued
    // before the next frame's grants
    const int64_t delay_words =
        (int64_t(env.eq_delay()) + int64_t(env.response_time())) / int64_t(build.ratio()) / int64_t(kUsWordBits);
    const int64_t last_start = std::min<int64_t>(
        build.frame_words(),
        int64_t(build.frame_words()) - delay_words + int64_t(config.issue_lead / kUsWordBits) - 600);
    unsigned start = unsigned(h.random_below(300));
    for (unsigned i = 0; i < per_frame && int64_t(start) < last_start; ++i) {
      const unsigned length = 1 + unsigned(h.random_below(h.random_below(4) == 0 ? 400 : 64));
      UsGrant grant = env.make_grant(frame, start, length, unsigned(h.random_below(config.profile_count)),
                                     h.random_below(2) != 0);
      const unsigned spacing = clear_words(env, grant);
      const unsigned roll = unsigned(h.random_below(100));
      if (roll < 2) {
        grant.length = 0;
      } else if (roll < 4 && config.profile_count < 8) {
        grant.profile = config.profile_count + unsigned(h.random_below(8 - config.profile_count));
      }
      if (frame.sfc_failed) aimed[grant.seed] = {Aim::kBadFrame, true, "grant of a discarded frame"};
      env.submit(grant);
      if (roll >= 96) {
        start += unsigned(h.random_below(spacing));
      } else {
        start += spacing + unsigned(h.random_below(h.random_below(8) == 0 ? 8 : 400));
      }
    }
  }
  if (!env.drain(env.frame_edges() * (build.max_eqd_frames + 4))) {
    h.fail("us: " + std::to_string(env.unanswered()) + " grants without verdict, " +
           std::to_string(env.unfinished()) + " without outcome");
  }

  // HEC counters over the frames in sync so far, away from a PSBd
  env.wait_register_window();
  unsigned sfc_fails = 0;
  unsigned ponid_fails = 0;
  for (const FrameArrival& frame : env.frames()) {
    if (!frame.in_sync) continue;
    const FrameSpec& spec = env.model_frame(frame.index).spec;
    sfc_fails += frame.sfc_failed;
    ponid_fails += hec_fails(spec.ponid, spec.ponid_flip);
  }
  env.write(HBL_SNAPSHOT_OFFSET, HBL_SNAPSHOT_TAKE_MASK);
  const uint32_t seen_discarded = env.read(HBL_FRAMES_DISCARDED_OFFSET);
  const uint32_t seen_sfc_fails = env.read(HBL_SFC_HEC_FAILS_OFFSET);
  const uint32_t seen_ponid_fails = env.read(HBL_PONID_HEC_FAILS_OFFSET);
  const uint32_t seen_corrected = env.read(HBL_CORRECTED_SYMBOLS_OFFSET);
  if (seen_discarded != sfc_fails || seen_sfc_fails != sfc_fails || seen_ponid_fails != ponid_fails) {
    h.fail("us: FRAMES_DISCARDED " + std::to_string(seen_discarded) + ", SFC_HEC_FAILS " +
           std::to_string(seen_sfc_fails) + ", PONID_HEC_FAILS " + std::to_string(seen_ponid_fails) + ", expected " +
           std::to_string(sfc_fails) + ", " + std::to_string(sfc_fails) + ", " + std::to_string(ponid_fails));
  }
  if (seen_corrected == 0) h.fail("us: CORRECTED_SYMBOLS is 0, so no error reached a codeword");
  env.finish();

  // the aimed verdicts; the env has compared every verdict with the model
  unsigned aimed_seen = 0;
  unsigned discarded_grants = 0;
  for (const UsEnv::VerdictRecord& record : env.verdict_log()) {
    const auto found = aimed.find(record.grant.seed);
    if (found == aimed.end()) continue;
    ++aimed_seen;
    const bool bad_frame = record.status == UsStatus::kBadFrame;
    if (bad_frame != (found->second.aim == Aim::kBadFrame)) {
      h.fail("us: " + found->second.what + ": " + record.grant.text() + " got " + us_status_name(record.status));
    }
    if (bad_frame && found->second.discarded_frame) ++discarded_grants;
  }
  if (aimed_seen != aimed.size()) {
    h.fail("us: " + std::to_string(aimed.size() - aimed_seen) + " aimed grants without a verdict");
  }

  env.report("us_line_errors");
  std::printf("us_line_errors: %s mode, strobe phase %u, %u frames, discarded", compat ? "compatibility" : "internal",
              phase, frame_count);
  for (uint64_t index : discarded) std::printf(" %llu", static_cast<unsigned long long>(index));
  std::printf("; %u symbol errors and %u uncorrectable codewords placed, %u bursts; counters: %u discarded, "
              "%u PON-ID HEC fails, %u corrected symbols; %u frames with aimed grants, %u grants of discarded "
              "frames\n",
              symbol_errors, uncorrectable, bursts, seen_discarded, seen_ponid_fails, seen_corrected, aimed_frames,
              discarded_grants);
  const UsStats& stats = env.stats();
  if (sfc_fails == 0 || discarded_grants == 0) {
    h.fail("us: stimulus: " + std::to_string(sfc_fails) + " discarded frames in sync, " +
           std::to_string(discarded_grants) + " grants of them");
  }
  if (stats.bursts_exact != stats.bursts_checked || stats.issued < 50) {
    h.fail("us: " + std::to_string(stats.bursts_exact) + " of " + std::to_string(stats.bursts_checked) +
           " bursts exact, " + std::to_string(stats.issued) + " issued");
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("us_line_errors: %.1f s, %llu line cycles\n", seconds, static_cast<unsigned long long>(h.line_cycle()));
}
