#include <algorithm>
#include <cstdio>
#include <string>
#include <utility>

#include "cover_points.h"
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
  const unsigned position = env.newest_frame()->position;
  const unsigned expected = env.compat() ? unsigned(env.slips() % width) : position;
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
    std::printf("%s: %s: the block locked %llu edges after the model\n", h.test_name().c_str(), where.c_str(),
                static_cast<unsigned long long>(h.line_cycle() - model_sync));
  }
  const unsigned offset = HBL_FIELD_GET(status, HBL_SYNC_STATUS_BIT_OFFSET);
  if (offset != expected || (env.compat() && position != 0))
    h.fail("us: " + where + ": SYNC_STATUS.bit_offset " + std::to_string(offset) + ", expected " +
           std::to_string(expected) + ", PSync at bit " + std::to_string(position));
  env.write(kRegIrqStatus, HBL_IRQ_ALL);
}

// Loss of signal 2,000 cycles into the next frame and 400 cycles long. The
// mode is written while it lasts, and the line loses `drop` bits, which
// moves the PSync that many bits earlier in the words.
void lose_and_switch(UsEnv& env, bool compat, unsigned drop) {
  Harness& h = env.h;
  env.run_to_frame(env.newest_frame()->index + 1, 2000);
  const uint64_t first = h.line_cycle();
  env.set_signal(false);
  h.run_line_cycles(20);
  env.set_compat(compat);
  env.drop_line_bits(drop);
  env.run_to_edge(first + 400);
  env.set_signal(true);
  if (!env.drain(env.frame_edges()))
    h.fatal("us: the flush of the loss at edge " + std::to_string(first) + " did not end");
}

// grants on the next `frames` frames, two or more on each, then every
// outcome; returns the bursts checked and how many were exact
std::pair<uint64_t, uint64_t> grant_frames(UsEnv& env, unsigned frames, unsigned per_frame,
                                           const std::string& where) {
  Harness& h = env.h;
  const uint64_t checked = env.stats().bursts_checked;
  const uint64_t exact = env.stats().bursts_exact;
  for (unsigned k = 0; k < frames; ++k) {
    const uint64_t index = env.newest_frame()->index + 1;
    env.run_to_frame(index, kTableSettle + 40);
    const FrameArrival& frame = *env.newest_frame();
    if (frame.index != index || !frame.in_sync)
      h.fatal("us: " + where + ": frame " + std::to_string(index) + " not in sync");
    const unsigned submitted = frame_grants(env, frame, per_frame);
    if (submitted < 2)
      h.fail("us: " + where + ": stimulus: " + std::to_string(submitted) + " grant on frame " + std::to_string(index));
  }
  if (!env.drain(env.frame_edges() * 4)) h.fatal("us: " + where + ": the grants did not drain");
  const uint64_t new_checked = env.stats().bursts_checked - checked;
  const uint64_t new_exact = env.stats().bursts_exact - exact;
  if (new_checked == 0) h.fail("us: " + where + ": no burst checked");
  std::printf("%s: %s: %llu bursts checked, %llu exact\n", h.test_name().c_str(), where.c_str(),
              static_cast<unsigned long long>(new_checked), static_cast<unsigned long long>(new_exact));
  return {new_checked, new_exact};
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

// Bursts timed from frames locked in internal mode after a change from
// compatibility mode, in which the deserializer keeps the slips it made. The
// first lock slips the PSync from well into the word to offset 0. Each loss
// of signal writes the new mode and drops line bits, so that the PSync comes
// back at a chosen offset of the slipped words. One internal-mode lock puts
// the arrival offset s + o at W or more, in the span of the next word, and
// the other below W. Between the two, a compatibility-mode lock slips on to
// another slip count.
HBL_TEST(slip_mode_change) {
  UsEnv env(h);
  env.set_expect_no_underrun(true);
  const UsBuild& build = env.build();
  const unsigned width = build.width;
  const unsigned frames = unsigned(h.plusarg("frames", 2));
  const unsigned per_frame = unsigned(h.plusarg("per_frame", 6));
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_laser(unsigned(h.random_below(200)), unsigned(h.random_below(200)));

  // first lock from W/4 to W - 2 bits into the word
  const unsigned first_offset = width / 4 + unsigned(h.random_below(width - 1 - width / 4));
  env.start_line(first_offset, true, h.random(), unsigned(h.random_below(4)));
  env.set_profiles(random_profiles(h, build.profiles, 6));
  env.set_profile_count(build.profiles);
  env.set_enable(true);
  if (!env.lock()) h.fatal("no first lock");
  if (env.slips() != first_offset)
    h.fail("us: " + std::to_string(env.slips()) + " slips for a PSync at bit " + std::to_string(first_offset));
  grant_frames(env, frames, per_frame, "compatibility mode, " + std::to_string(env.slips()) + " slips");

  const bool carry_first = h.random_below(2) != 0;
  unsigned position = 0;
  for (unsigned round = 0; round < 2; ++round) {
    const bool carry = (round == 0) == carry_first;
    const unsigned slipped = unsigned(env.slips() % width);
    const unsigned offset = carry ? width - slipped + unsigned(h.random_below(slipped))
                                  : 1 + unsigned(h.random_below(width - 1 - slipped));
    lose_and_switch(env, false, (position + width - offset) % width);
    const std::string where = "internal mode " + std::to_string(round);
    relock(env, where);
    const FrameArrival& frame = *env.newest_frame();
    position = frame.position;
    const unsigned arrival_offset = slipped + position;
    if (position != offset || (arrival_offset >= width) != carry)
      h.fatal("us: " + where + ": stimulus: PSync at bit " + std::to_string(position) + ", meant " +
              std::to_string(offset));
    std::printf("%s: %s: s %u, o %u, d %u, T %lld\n", h.test_name().c_str(), where.c_str(), slipped, position,
                arrival_offset, static_cast<long long>(frame.arrival));
    const auto [checked, exact] = grant_frames(env, frames + 1, per_frame,
                                               where + (carry ? ", d >= W" : ", d < W"));
    if (checked > 0 && exact == checked) cover::hit(carry ? "us.mode_change_carry" : "us.mode_change_no_carry", exact);
    if (round == 1) break;

    // back to compatibility mode, slipping to a count that leaves room for
    // the other case
    unsigned target = 1 + unsigned(h.random_below(width - 2));
    if (target == slipped) target = target % (width - 2) + 1;
    const unsigned more = (target + width - slipped) % width;
    lose_and_switch(env, true, (position + width - more) % width);
    relock(env, "compatibility mode after " + where);
    position = 0;
    if (env.slips() % width != target)
      h.fail("us: " + std::to_string(env.slips()) + " slips, " + std::to_string(more) + " meant after " + where);
    grant_frames(env, frames, per_frame, "compatibility mode, " + std::to_string(env.slips()) + " slips");
  }

  env.finish();
  env.report("slip_mode_change");
}
