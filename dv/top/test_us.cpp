#include <algorithm>
#include <chrono>
#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "us_env.h"

using namespace us;

namespace {

// line, registers and lock; timing registers written before the lock apply
// to every frame in sync
void bring_up(UsEnv& env, bool compat, unsigned phase, unsigned max_repeats) {
  Harness& h = env.h;
  env.start_line(unsigned(h.random_below(unsigned(h.width()))), compat, h.random(), phase);
  env.set_profiles(random_profiles(h, env.build().profiles, max_repeats));
  env.set_enable(true);
  env.lock();
}

// spacing in words after a burst so that the next one passes the checks
unsigned clear_words(const UsEnv& env, const UsGrant& grant) {
  const UsConfig& config = env.config();
  const uint64_t bits = us_burst_bits(grant, config.profiles[grant.profile % 8]) + config.lead + config.lag;
  const unsigned needed = unsigned(bits / kUsWordBits) + 2;
  return std::max(needed, kMinSpacingWords * env.build().width / kUsWordBits);
}

const FrameArrival& frame_with_index(const UsEnv& env, uint64_t index) {
  for (const FrameArrival& frame : env.frames()) {
    if (frame.index == index) return frame;
  }
  return env.frames().back();
}

void write_keystream_vectors(Harness& h, FILE* dump) {
  const std::vector<uint64_t> seeds = {kSeedMask, 1, uint64_t(1) << 57, h.random() & kSeedMask,
                                       h.random() & kSeedMask};
  for (uint64_t seed : seeds) {
    const unsigned count = 4096;
    const std::vector<uint8_t> bits = us_keystream(seed, count);
    std::string text;
    for (unsigned byte = 0; byte < count / 8; ++byte) {
      unsigned value = 0;
      for (unsigned b = 0; b < 8; ++b) value = (value << 1) | bits[byte * 8 + b];
      char digits[3];
      std::snprintf(digits, sizeof digits, "%02x", value);
      text += digits;
    }
    std::fprintf(dump, "K %015llx %u %s\n", static_cast<unsigned long long>(seed), count, text.c_str());
  }
}

FILE* open_dump(Harness& h, UsEnv& env) {
  if (!h.has_plusarg("dump")) return nullptr;
  const std::string path =
      "us_dump_" + h.test_name() + "_" + std::to_string(h.width()) + "_" + std::to_string(h.seed()) + ".txt";
  FILE* dump = std::fopen(path.c_str(), "w");
  if (!dump) h.fatal("cannot write " + path);
  write_keystream_vectors(h, dump);
  env.set_dump(dump);
  return dump;
}

// a verdict the stimulus aimed at; the env has already compared it with the model
void expect_last(Harness& h, const UsEnv& env, UsStatus status, const std::string& what) {
  if (env.verdict_log().empty() || env.verdict_log().back().status != status) {
    const std::string seen = env.verdict_log().empty() ? "none" : us_status_name(env.verdict_log().back().status);
    h.fail("us: " + what + ": verdict " + seen + ", the case needs " + us_status_name(status));
  }
}

// one grant, accepted at exactly `accepted` with nothing queued, run to its verdict
void single(UsEnv& env, const UsGrant& grant, uint64_t accepted) {
  Harness& h = env.h;
  if (accepted <= env.edge() + 2) h.fail("us: stimulus: acceptance edge " + std::to_string(accepted) + " already past");
  env.submit(grant, accepted);
  env.run_to_edge(accepted + 1);
  while (env.unanswered() > 0 || env.unsent() > 0) h.run_line_cycles(16);
}

unsigned random_length(Harness& h, const UsBuild& build) {
  const unsigned roll = unsigned(h.random_below(100));
  if (roll < 65) return 1 + unsigned(h.random_below(64));
  if (roll < 93) return 65 + unsigned(h.random_below(236));
  return 300 + unsigned(h.random_below(build.xgspon ? 2000 : 700));
}

// mostly under one frame, so the queue holds more grants per frame; values
// above the limit check the clamp
uint32_t random_eq_delay(Harness& h, const UsBuild& build, uint64_t above_limit) {
  if (h.random_below(10) < 7) return uint32_t(h.random_below(kFrameBits));
  return uint32_t(h.random_below(uint64_t(build.max_eqd_frames) * kFrameBits + above_limit + 1));
}

// With +start_ref=1 half the grants mark the first bit after the delimiter.
// Most of those move their start word past the header, so the burst stays
// where the spacing put it. The rest keep it, so their u0 moves back, and a
// frame's first grant among them starts at word 0 or 1, before the upstream
// frame. The draws come after the others, so the stimulus without the
// plusarg is unchanged.
void random_frame_grants(UsEnv& env, const FrameArrival& frame, unsigned count) {
  Harness& h = env.h;
  const bool draw_start_ref = h.plusarg("start_ref", 0) != 0;
  const UsBuild& build = env.build();
  const UsConfig& config = env.config();
  unsigned start = unsigned(h.random_below(300));
  for (unsigned i = 0; i < count && start < build.frame_words(); ++i) {
    const unsigned profile = unsigned(h.random_below(config.profile_count));
    UsGrant grant = env.make_grant(frame, start, random_length(h, build), profile, h.random_below(2) != 0);
    const unsigned spacing = clear_words(env, grant);
    const unsigned roll = unsigned(h.random_below(100));
    if (roll < 2) {
      grant.sfc_low ^= 0x80;
    } else if (roll < 3) {
      grant.length = 0;
    } else if (roll < 4) {
      grant.start = build.frame_words() + unsigned(h.random_below(1000));
    } else if (roll < 6 && config.profile_count < 8) {
      grant.profile = config.profile_count + unsigned(h.random_below(8 - config.profile_count));
    }
    if (draw_start_ref) {
      const unsigned reference = unsigned(h.random_below(8));
      grant.start_ref = reference >= 4;
      if (reference >= 4 && reference < 7) grant.start += 2 * (config.profiles[grant.profile % 8].repeats + 1);
      if (reference == 7 && i == 0) grant.start = unsigned(h.random_below(2));
    }
    env.submit(grant);
    if (h.random_below(100) < 4) {
      start += unsigned(h.random_below(spacing));
    } else {
      start += spacing + unsigned(h.random_below(40));
    }
  }
}

}  // namespace

HBL_TEST(us_model_selftest) {
  std::string report;
  const bool ok = us_model_selftest(report);
  std::printf("%s", report.c_str());
  if (!ok) h.fail("model self-test failed");
}

// Random grants on every frame: random offsets and modes, timing registers
// changed between frames, random profiles and laser settings, FEC on and off,
// payload at or above the minimum duty, four segments with line resets so
// that XG-PON runs all four strobe phases.
HBL_TEST(us_random) {
  const auto started = std::chrono::steady_clock::now();
  UsEnv env(h);
  FILE* dump = open_dump(h, env);
  const UsBuild& build = env.build();
  const uint64_t target = h.plusarg("grants", 10000);
  const unsigned segments = unsigned(h.plusarg("segments", 4));
  const unsigned per_frame = unsigned(h.plusarg("per_frame", 48));
  env.set_packet_chooser([&env](const UsGrant& grant) { return env.random_packet(grant, 3, 3, 1); });
  h.set_watchdog(~uint64_t(0) / 2);

  for (unsigned segment = 0; segment < segments; ++segment) {
    if (segment > 0) env.reset_line();
    const bool compat = segment % 2 == 1;
    const unsigned phase = unsigned((segment + h.seed()) % 4);
    env.set_duty(segment == 2 ? Duty::kFull : Duty::kRandom);
    const unsigned laser_limit = h.random_below(8) == 0 ? 4096 : 300;
    env.set_laser(unsigned(h.random_below(laser_limit)), unsigned(h.random_below(laser_limit)));
    const uint32_t issue_lead = uint32_t(h.random_below(4) == 0 ? h.random_below(4096) : 4096 + h.random_below(16000));
    env.set_issue_lead(issue_lead);
    env.set_profile_count(1 + uint32_t(h.random_below(build.profiles + 2)));
    env.set_eq_delay(random_eq_delay(h, build, 1000));
    env.set_response_time(uint32_t(h.random_below(1u << 20)));
    bring_up(env, compat, phase, h.random_below(4) == 0 ? 40 : 6);

    const uint64_t segment_target = target * (segment + 1) / segments;
    uint64_t index = env.newest_frame()->index + 1;
    while (env.submitted() < segment_target) {
      env.run_to_frame(index, kTableSettle + 40);
      const FrameArrival& frame = frame_with_index(env, index);
      if (env.unsent() == 0 && env.edge() < frame.psync_edge + env.frame_edges() / 2) {
        random_frame_grants(env, frame, std::min<uint64_t>(per_frame, segment_target - env.submitted()));
      }
      if (h.random_below(5) == 0) {
        env.wait_register_window();
        if (h.random_below(2)) {
          env.set_eq_delay(random_eq_delay(h, build, 0));
        } else {
          env.set_response_time(uint32_t(h.random_below(1u << 20)));
        }
      }
      index = env.newest_frame()->index + 1;
    }
    if (!env.drain(env.frame_edges() * (build.max_eqd_frames + 4))) {
      h.fail("us: segment " + std::to_string(segment) + " did not drain: " + std::to_string(env.unanswered()) +
             " without verdict, " + std::to_string(env.unfinished()) + " without outcome");
    }
    std::printf("us_random: segment %u (%s, strobe phase %u) done at %llu grants\n", segment,
                compat ? "compatibility" : "internal", phase, static_cast<unsigned long long>(env.submitted()));
  }
  env.finish();
  if (dump) std::fclose(dump);
  env.report("us_random");
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("us_random: %.1f s, %llu line cycles\n", seconds, static_cast<unsigned long long>(h.line_cycle()));
}

// Every rejection at its boundary and one bit either side.
HBL_TEST(us_boundaries) {
  UsEnv env(h);
  env.set_expect_no_underrun(true);
  FILE* dump = open_dump(h, env);
  const UsBuild& build = env.build();
  const unsigned width = build.width;
  const unsigned ratio = build.ratio();
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_laser(64, 64);
  env.set_issue_lead(8192);
  env.set_eq_delay(1000);
  bring_up(env, h.random_below(2) != 0, unsigned(h.random_below(4)), 3);
  // profile 0 without repeats keeps the bursts of the spacing case short
  std::vector<UsProfile> profiles = random_profiles(h, build.profiles, 3);
  profiles[0].repeats = 0;
  env.set_profiles(profiles);
  const UsConfig& config = env.config();

  // LATE: I one bit below, at and one bit above tau(c)
  {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 200;
    for (int delta = -1; delta <= 1; ++delta) {
      const UsGrant grant = env.make_grant(frame, start, 4, 0, false);
      const int64_t u0 = env.burst_start(frame, start);
      const int64_t target = u0 - int64_t(config.lead) - 8192;
      const int64_t check = target * int64_t(ratio) / int64_t(width);
      const int64_t issue_lead = u0 - int64_t(config.lead) - env.timing().tau(check) - delta;
      env.set_issue_lead(uint32_t(issue_lead));
      single(env, grant, uint64_t(check) - kCheckLatency);
      expect_last(h, env, delta < 0 ? UsStatus::kLate : UsStatus::kIssued,
                  "LATE boundary, I - tau(c) = " + std::to_string(delta));
      start += 600;
    }
    env.set_issue_lead(8192);
  }

  // OVERLAP on the window: u0 - lead one above, at and one below u1(p) + lag
  {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 100;
    const unsigned step = kMinSpacingWords * width / kUsWordBits + 4;
    for (int delta = 0; delta <= 2; ++delta) {
      UsGrant first = env.make_grant(frame, start, 1, 0, false);
      UsProfile profile = config.profiles[0];
      const int64_t gap = int64_t(kUsWordBits) * step - int64_t(us_burst_bits(first, profile)) + 1;
      const int64_t sum = gap - 1 + delta;
      env.set_laser(unsigned(sum / 2), unsigned(sum - sum / 2));
      env.submit(first);
      env.submit(env.make_grant(frame, start + step, 1, 0, false));
      while (env.unanswered() > 0 || env.unsent() > 0) h.run_line_cycles(16);
      expect_last(h, env, delta == 0 ? UsStatus::kIssued : UsStatus::kOverlap,
                  "window OVERLAP boundary, lead + lag = gap - 1 + " + std::to_string(delta));
      start += 3 * step + 400;
    }
    env.set_laser(16, 16);
  }

  // OVERLAP on the 8W spacing: u0 one below, at and one above u0(p) + 8W,
  // reached across a frame boundary with a one-bit EQ_DELAY step
  {
    const uint32_t base = 4000;
    const unsigned spacing_words = kMinSpacingWords * width / kUsWordBits;
    for (int delta = -1; delta <= 1; ++delta) {
      env.wait_register_window();
      env.set_eq_delay(base);
      const uint64_t first_index = env.newest_frame()->index + 1;
      env.run_to_frame(first_index, 200);
      env.wait_register_window();
      const FrameArrival first = frame_with_index(env, first_index);
      const unsigned last_start = build.frame_words() - spacing_words;
      const int64_t u0_first = env.burst_start(first, last_start);
      // EQ_DELAY of the next frame that puts its start word at u0(p) + 8W + delta
      uint32_t chosen = 0;
      bool found = false;
      for (uint32_t eq_delay = base - 16; eq_delay <= base + 16 && !found; ++eq_delay) {
        const int64_t arrival = first.arrival + int64_t(kFrameBits);
        const int64_t u0 =
            env.timing().frame_start(arrival, env.response_time(), eq_delay);
        if (u0 - u0_first == int64_t(kMinSpacingWords) * width + delta) {
          chosen = eq_delay;
          found = true;
        }
      }
      if (!found) h.fail("us: stimulus: no EQ_DELAY gives a spacing of 8W + " + std::to_string(delta));
      env.set_eq_delay(chosen);
      env.run_to_frame(first_index + 1, kTableSettle + 40);
      const FrameArrival second = frame_with_index(env, first_index + 1);
      env.submit(env.make_grant(first, last_start, 1, 0, false));
      env.submit(env.make_grant(second, 0, 1, 0, false));
      while (env.unanswered() > 0 || env.unsent() > 0) h.run_line_cycles(16);
      expect_last(h, env, delta < 0 ? UsStatus::kOverlap : UsStatus::kIssued,
                  "spacing OVERLAP boundary, u0 - u0(p) - 8W = " + std::to_string(delta));
    }
    env.wait_register_window();
    env.set_eq_delay(1000);
  }

  // BAD_FRAME: SFC at the table's ends, start and length limits; a bad
  // profile shows the frame checks passed
  {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival newest = *env.newest_frame();
    const unsigned frames = build.table_frames();
    const FrameArrival oldest = frame_with_index(env, newest.index - (frames - 1));
    const FrameArrival evicted = frame_with_index(env, newest.index - frames);
    const unsigned bad = config.profile_count;
    const unsigned words = build.frame_words();
    struct Case {
      const FrameArrival* frame;
      unsigned start, length, profile;
      UsStatus status;
      const char* what;
    };
    FrameArrival next = newest;
    next.sfc = (newest.sfc + 1) & kFieldMask;
    const std::vector<Case> cases = {
        {&oldest, 0, 1, bad, UsStatus::kBadProfile, "oldest frame in the table"},
        {&evicted, 0, 1, bad, UsStatus::kBadFrame, "frame just dropped from the table"},
        {&next, 0, 1, bad, UsStatus::kBadFrame, "frame not yet received"},
        {&newest, words - 1, 1, bad, UsStatus::kBadProfile, "start at the last word"},
        {&newest, words, 1, bad, UsStatus::kBadFrame, "start at the frame length"},
        {&newest, words + 1, 1, bad, UsStatus::kBadFrame, "start above the frame length"},
        {&newest, 0, 0, bad, UsStatus::kBadFrame, "length 0"},
        {&newest, 0, 1, bad, UsStatus::kBadProfile, "length 1"},
        {&newest, 0, words, bad, UsStatus::kBadProfile, "length at the frame length"},
        {&newest, 0, words + 1, bad, UsStatus::kBadFrame, "length above the frame length"},
    };
    for (const Case& c : cases) {
      env.submit(env.make_grant(*c.frame, c.start, c.length, c.profile, false));
      while (env.unanswered() > 0 || env.unsent() > 0) h.run_line_cycles(4);
      expect_last(h, env, c.status, std::string("BAD_FRAME boundary, ") + c.what);
    }
  }

  // BAD_PROFILE at PROFILE_COUNT, with the stored count at both clamps; an
  // old frame makes a passing grant LATE
  {
    const FrameArrival old = frame_with_index(env, env.newest_frame()->index - 2);
    const std::vector<uint32_t> counts = {3, build.profiles, 0, 15};
    for (uint32_t written : counts) {
      env.set_profile_count(written);
      const unsigned count = config.profile_count;
      for (unsigned profile = count > 0 ? count - 1 : 0; profile <= count + 1 && profile < 8; ++profile) {
        env.submit(env.make_grant(old, 0, 1, profile, false));
        while (env.unanswered() > 0 || env.unsent() > 0) h.run_line_cycles(4);
        expect_last(h, env, profile < count ? UsStatus::kLate : UsStatus::kBadProfile,
                    "BAD_PROFILE boundary, profile " + std::to_string(profile) + " with PROFILE_COUNT written " +
                        std::to_string(written));
      }
    }
    env.set_profile_count(build.profiles);
  }

  env.finish();
  if (dump) std::fclose(dump);
  env.report("us_boundaries");
}

// Four frames of grants queued behind one far in the future, then a grant on
// every cycle up to the queue depth; ready low while full.
HBL_TEST(us_queue_full) {
  UsEnv env(h);
  env.set_expect_no_underrun(true);
  const UsBuild& build = env.build();
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_laser(64, 64);
  env.set_issue_lead(8192);
  env.set_eq_delay(uint32_t(build.max_eqd_frames * kFrameBits));
  bring_up(env, false, unsigned(h.random_below(4)), 0);
  env.set_ready_exact(true);
  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env.newest_frame();

  const unsigned depth = build.queue_depth();
  const unsigned step = build.frame_words() / (depth + 4);
  const unsigned length = std::max(1u, step / 4);
  unsigned start = 0;
  for (unsigned i = 0; i < build.max_grants * build.max_eqd_frames; ++i, start += step) {
    env.submit(env.make_grant(frame, start, length, 0, i % 2 == 0));
  }
  while (env.unsent() > 0) h.run_line_cycles(1);
  if (env.queued() != build.max_grants * build.max_eqd_frames) {
    h.fail("us: " + std::to_string(env.queued()) + " grants queued before the burst, expected " +
           std::to_string(build.max_grants * build.max_eqd_frames));
  }

  // the burst: one grant per cycle
  h.run_line_cycles(8);
  const uint64_t first_edge = env.edge() + 2;
  for (unsigned i = 0; i < build.max_grants; ++i, start += step) {
    env.submit(env.make_grant(frame, start, length, 0, false), first_edge);
  }
  env.run_to_edge(first_edge + build.max_grants + 2);
  if (env.unsent() != 0 || env.queued() != depth) {
    h.fail("us: the burst of " + std::to_string(build.max_grants) + " grants was not taken in as many cycles: " +
           std::to_string(env.unsent()) + " left, " + std::to_string(env.queued()) + " queued");
  }

  // full: one more waits for the first verdict
  env.submit(env.make_grant(frame, start, length, 0, false));
  h.run_line_cycles(2000);
  const uint32_t status = env.read(kRegUsStatus);
  if (HBL_FIELD_GET(status, HBL_US_STATUS_QUEUED) != depth) {
    h.fail("us: US_STATUS.queued " + std::to_string(HBL_FIELD_GET(status, HBL_US_STATUS_QUEUED)) +
           " with the queue full, expected " +
           std::to_string(depth));
  }
  if (env.unsent() != 1) h.fail("us: a grant was taken while the queue was full");
  while (env.verdict_log().empty()) h.run_line_cycles(64);
  h.run_line_cycles(4);
  if (env.unsent() != 0) h.fail("us: the waiting grant was not taken after the first verdict");
  std::printf("us_queue_full: ready low for %llu edges with the queue full\n",
              static_cast<unsigned long long>(env.ready_low_full_edges()));
  env.finish();
  env.report("us_queue_full");
}

// EQ_DELAY stepped up and down between frames with grants of the frames on
// both sides still queued.
HBL_TEST(us_eqd_change) {
  UsEnv env(h);
  env.set_expect_no_underrun(true);
  FILE* dump = open_dump(h, env);
  const UsBuild& build = env.build();
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kRandom);
  env.set_laser(32, 32);
  env.set_issue_lead(8192);
  const uint32_t middle = uint32_t(build.max_eqd_frames * kFrameBits / 2);
  env.set_eq_delay(middle);
  bring_up(env, h.random_below(2) != 0, unsigned(h.random_below(4)), 4);

  const int64_t steps[] = {0, 250000, -100000, 1, -1, 3, -3, 600000, -900000, 12345, -7, 0};
  uint32_t eq_delay = middle;
  for (int64_t step : steps) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = unsigned(h.random_below(64));
    for (unsigned i = 0; i < 12 && start < build.frame_words(); ++i) {
      const unsigned length = 1 + unsigned(h.random_below(build.xgspon ? 1500 : 300));
      const UsGrant grant = env.make_grant(frame, start, length, unsigned(h.random_below(build.profiles)),
                                           h.random_below(2) != 0);
      env.submit(grant);
      start += clear_words(env, grant) + unsigned(h.random_below(build.frame_words() / 24));
    }
    env.wait_register_window();
    eq_delay = uint32_t(std::max<int64_t>(0, int64_t(eq_delay) + step));
    env.set_eq_delay(eq_delay);
  }
  env.finish();
  if (dump) std::fclose(dump);
  env.report("us_eqd_change");
  if (env.stats().issued < 40) h.fail("us: only " + std::to_string(env.stats().issued) + " bursts issued");
}

// Grants at the first and last word of the upstream frame, a burst running
// past the frame end, and an upstream frame lined up with the downstream one
// so that bursts go out while frames arrive.
HBL_TEST(us_frame_span) {
  UsEnv env(h);
  env.set_expect_no_underrun(true);
  FILE* dump = open_dump(h, env);
  const UsBuild& build = env.build();
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kRandom);
  env.set_laser(64, 64);
  env.set_issue_lead(8192);
  env.set_response_time(kResponseReset);
  env.set_eq_delay(uint32_t(kFrameBits - kResponseReset));
  bring_up(env, h.random_below(2) != 0, unsigned(h.random_below(4)), 2);
  const unsigned words = build.frame_words();

  struct Plan {
    unsigned start, length;
  };
  const std::vector<std::vector<Plan>> frames = {
      {{0, 50}, {words / 2, 100}, {words - 20, 100}},
      {{0, 10}, {200, 58}, {words - 1, 1}},
      {{0, 1}, {40, 59}, {words - 1, 300}},
      {{20, 5}, {words - 60, 200}},
      {{0, 117}, {words - 1, 1}},
  };
  for (const auto& plans : frames) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    for (const Plan& plan : plans) {
      env.submit(env.make_grant(frame, plan.start, plan.length, unsigned(h.random_below(build.profiles)),
                                h.random_below(2) != 0));
    }
  }
  env.finish();
  if (dump) std::fclose(dump);
  env.report("us_frame_span");
  if (env.stats().issued < 8) h.fail("us: only " + std::to_string(env.stats().issued) + " bursts issued");
}

// Payload below the minimum duty, stalled, short and long packets: every
// UNDERRUN and length_mismatch outcome as the in-time rule gives it.
HBL_TEST(us_underrun) {
  UsEnv env(h);
  const UsBuild& build = env.build();
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_laser(64, 64);
  env.set_issue_lead(4096);
  env.set_eq_delay(uint32_t(h.random_below(kFrameBits)));
  bring_up(env, h.random_below(2) != 0, unsigned(h.random_below(4)), 4);
  env.set_packet_chooser([&env](const UsGrant& grant) { return env.random_packet(grant, 20, 20, 20); });

  const Duty duties[] = {Duty::kBelow, Duty::kRandom, Duty::kBelow, Duty::kFull, Duty::kBelow, Duty::kRandom};
  for (Duty duty : duties) {
    env.set_duty(duty);
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = unsigned(h.random_below(100));
    for (unsigned i = 0; i < 20 && start < build.frame_words(); ++i) {
      const UsGrant grant = env.make_grant(frame, start, 1 + unsigned(h.random_below(build.xgspon ? 800 : 200)),
                                           unsigned(h.random_below(build.profiles)), h.random_below(2) != 0);
      env.submit(grant);
      start += clear_words(env, grant) + unsigned(h.random_below(200));
    }
  }
  env.finish();
  env.report("us_underrun");
  if (env.stats().underrun == 0 || env.stats().mismatched == 0) {
    h.fail("us: the stimulus gave no UNDERRUN or no length_mismatch outcome");
  }
}
