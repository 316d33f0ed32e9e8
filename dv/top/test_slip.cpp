#include <algorithm>
#include <cstdio>
#include <string>

#include "harness.h"
#include "us_env.h"

using namespace us;

namespace {

// grants on one frame in sync, spaced so that every one passes its checks
unsigned frame_grants(UsEnv& env, const FrameArrival& frame, unsigned count) {
  Harness& h = env.h;
  const UsBuild& build = env.build();
  const UsConfig& config = env.config();
  unsigned start = unsigned(h.random_below(300));
  unsigned submitted = 0;
  for (; submitted < count; ++submitted) {
    const unsigned length = 1 + unsigned(h.random_below(h.random_below(4) == 0 ? 600 : 64));
    const UsGrant grant = env.make_grant(frame, start, length, unsigned(h.random_below(config.profile_count)),
                                         h.random_below(2) != 0);
    const uint64_t bits = us_burst_bits(grant, config.profiles[grant.profile]) + config.lead + config.lag;
    const unsigned spacing =
        std::max(unsigned(bits / kUsWordBits) + 2, kMinSpacingWords * build.width / kUsWordBits);
    if (start + spacing >= build.frame_words()) break;
    env.submit(grant);
    start += spacing + unsigned(h.random_below(40));
  }
  return submitted;
}

// Runs until the model is in sync, which is at the second PSync after the
// loss, and checks SYNC_STATUS then. A block that is not in sync by then
// fails the test, which goes on once the block has locked, so that the burst
// timing after the slips is still checked.
void relock(UsEnv& env, const std::string& where) {
  Harness& h = env.h;
  const uint64_t limit = h.line_cycle() + 6 * env.frame_edges();
  while (!env.in_sync() && h.line_cycle() < limit) h.run_line_cycles(256);
  if (!env.in_sync()) h.fatal("us: " + where + ": the model found no sync");
  const uint64_t model_sync = h.line_cycle();
  h.run_line_cycles(64);
  const unsigned width = env.build().width;
  const unsigned expected = unsigned(env.slips() % width);
  uint32_t status = env.read(kRegSyncStatus);
  if (HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE) != HBL_SYNC_STATE_SYNC) {
    h.fail("us: " + where + ": SYNC_STATUS state " + std::to_string(HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE)) +
           " at the second PSync after the loss, " + std::to_string(env.slips()) + " slips since the line reset");
    const uint64_t late = h.line_cycle() + 3 * env.frame_edges();
    while (HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE) != HBL_SYNC_STATE_SYNC && h.line_cycle() < late) {
      h.run_line_cycles(1024);
      status = env.read(kRegSyncStatus);
    }
    if (HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE) != HBL_SYNC_STATE_SYNC) h.fatal("us: " + where + ": no sync three frames later either");
    std::printf("slip_us_timing: %s: the block locked %llu edges after the model\n", where.c_str(),
                static_cast<unsigned long long>(h.line_cycle() - model_sync));
  }
  const unsigned offset = HBL_FIELD_GET(status, HBL_SYNC_STATUS_BIT_OFFSET);
  if (offset != expected || env.newest_frame()->position != 0)
    h.fail("us: " + where + ": SYNC_STATUS.bit_offset " + std::to_string(offset) + ", expected " +
           std::to_string(expected) + ", PSync at bit " + std::to_string(env.newest_frame()->position));
  env.write(kRegIrqStatus, HBL_IRQ_ALL);
}

}  // namespace

// Burst timing in compatibility mode after more than 2W slips since the line
// reset. Every relock follows a loss of signal in which the line loses a few
// bits, so the frame needs nearly a word of slips to reach offset 0 again.
// The grants after each lock, the last ones after more than 2W slips, must
// give bursts exact to the bit.
HBL_TEST(slip_us_timing) {
  UsEnv env(h);
  env.set_expect_no_underrun(true);
  const UsBuild& build = env.build();
  const unsigned width = build.width;
  const unsigned relocks = unsigned(h.plusarg("relocks", 3));
  const unsigned per_frame = unsigned(h.plusarg("per_frame", 12));
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_laser(unsigned(h.random_below(200)), unsigned(h.random_below(200)));
  env.set_issue_lead(8192);
  env.set_eq_delay(uint32_t(h.random_below(kFrameBits / 2)));
  env.set_response_time(uint32_t(h.random_below(1u << 16)));
  env.start_line(unsigned(h.random_below(width)), true, h.random(), unsigned(h.random_below(4)));
  env.set_profiles(random_profiles(h, build.profiles, 6));
  env.set_profile_count(build.profiles);
  env.set_enable(true);
  if (!env.lock()) h.fatal("no first lock");

  uint64_t checked_before_last = 0;
  for (unsigned round = 0; round <= relocks; ++round) {
    if (round == relocks) {
      if (env.slips() < 2 * uint64_t(width) + 1)
        h.fail("us: only " + std::to_string(env.slips()) + " slips before the last grants, not more than 2W");
      checked_before_last = env.stats().bursts_checked;
    }

    // grants on the next two frames
    for (unsigned k = 0; k < 2; ++k) {
      const uint64_t index = env.newest_frame()->index + 1;
      env.run_to_frame(index, kTableSettle + 40);
      const FrameArrival& frame = *env.newest_frame();
      if (frame.index != index || !frame.in_sync) h.fatal("us: frame " + std::to_string(index) + " not in sync");
      frame_grants(env, frame, per_frame);
    }
    if (!env.drain(env.frame_edges() * 4)) h.fatal("us: round " + std::to_string(round) + " did not drain");
    std::printf("slip_us_timing: round %u, %llu slips, %llu bursts checked\n", round,
                static_cast<unsigned long long>(env.slips()),
                static_cast<unsigned long long>(env.stats().bursts_checked));
    if (round == relocks) break;

    // loss of signal in mid-frame; the line loses 1 to W/8 bits meanwhile
    env.run_to_edge(env.newest_frame()->psync_edge + env.frame_edges() / 3);
    env.set_signal(false);
    h.run_line_cycles(100);
    env.drop_line_bits(1 + unsigned(h.random_below(width / 8)));
    h.run_line_cycles(100 + h.random_below(200));
    env.set_signal(true);
    if (!env.drain(env.frame_edges())) h.fatal("us: the flush of round " + std::to_string(round) + " did not end");
    relock(env, "relock " + std::to_string(round));
  }

  const uint64_t last = env.stats().bursts_checked - checked_before_last;
  if (last == 0) h.fail("us: no burst checked after the last relock");
  std::printf("slip_us_timing: %llu slips in all, %llu bursts after the last relock\n",
              static_cast<unsigned long long>(env.slips()), static_cast<unsigned long long>(last));
  env.finish();
  env.report("slip_us_timing");
}
