#include <algorithm>
#include <cstdio>
#include <string>

#include "cover_points.h"
#include "harness.h"
#include "us_env.h"

using namespace us;

namespace {

// words from one start to the next one that passes the OVERLAP check
unsigned clear_gap(const UsEnv& env, const UsGrant& grant) {
  const UsConfig& config = env.config();
  const uint64_t bits = us_burst_bits(grant, config.profiles[grant.profile % 8]) + config.lead + config.lag;
  return std::max(unsigned(bits / kUsWordBits) + 2, kMinSpacingWords * env.build().width / kUsWordBits);
}

void frame_grants(UsEnv& env, const FrameArrival& frame, unsigned count) {
  Harness& h = env.h;
  const UsBuild& build = env.build();
  unsigned start = unsigned(h.random_below(200));
  for (unsigned i = 0; i < count && start < build.frame_words(); ++i) {
    const unsigned length = 1 + unsigned(h.random_below(build.xgspon ? 600 : 150));
    const UsGrant grant = env.make_grant(frame, start, length, unsigned(h.random_below(build.profiles)),
                                         h.random_below(2) != 0);
    env.submit(grant);
    start += clear_gap(env, grant) + unsigned(h.random_below(build.frame_words() / (2 * count)));
  }
}

}  // namespace

// Grants on every frame in sync while the SFC wraps from 2^51 - 1 to 0, then
// across a forward and a backward SFC jump. Two frames of equalization delay
// keep the grants of the frames on both sides of each step queued together.
HBL_TEST(us_sfc_edges) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kFull);
  const UsBuild& build = env.build();
  env.set_laser(64, 64);
  env.set_issue_lead(8192);
  env.set_eq_delay(uint32_t(std::min(2u, unsigned(build.max_eqd_frames)) * kFrameBits));
  env.set_profile_count(build.profiles);
  env.set_profiles(random_profiles(h, build.profiles, 3));
  env.start_line(unsigned(h.random_below(unsigned(h.width()))), false, kFieldMask - 4, unsigned(h.random_below(4)));
  env.set_enable(true);
  env.lock();

  // SFC offsets applied after each frame: the wrap first, then the jumps,
  // whose low bytes stay clear of every frame in the table
  const int64_t steps[] = {0, 0, 0, 0, 0, 0, 0, 5000, 0, 0, -3000, 0, 0};
  for (int64_t step : steps) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    frame_grants(env, frame, 4);
    if (step != 0) env.set_line_sfc((frame.sfc + 1 + uint64_t(step)) & kFieldMask);
  }
  if (!env.drain(env.frame_edges() * (build.max_eqd_frames + 4))) {
    h.fail("us: " + std::to_string(env.unanswered()) + " grants without verdict, " +
           std::to_string(env.unfinished()) + " without outcome");
  }
  env.finish();
  env.report("us_sfc_edges");

  const UsStats& stats = env.stats();
  if (stats.bursts_exact != stats.bursts_checked || stats.issued < 40) {
    h.fail("us: " + std::to_string(stats.bursts_exact) + " of " + std::to_string(stats.bursts_checked) +
           " bursts exact, " + std::to_string(stats.issued) + " issued");
  }
  for (const char* bin : {"us.sfc_wrap", "us.sfc_jump_forward", "us.sfc_jump_backward"}) {
    if (cover::count(bin) == 0) h.fail(std::string("us: stimulus: no frame in sync counted in ") + bin);
  }
}
