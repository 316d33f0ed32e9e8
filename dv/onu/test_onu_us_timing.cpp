#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <ctime>
#include <string>
#include <vector>

#include "onu_us_env.h"

namespace {

using namespace onu;

Allocation timing_structure(uint32_t alloc_id, uint32_t start_time, uint32_t grant_size, unsigned profile, bool dbru,
                            bool ploamu) {
  Allocation allocation;
  allocation.alloc_id = alloc_id;
  allocation.start_time = start_time;
  allocation.grant_size = grant_size;
  allocation.profile = profile;
  allocation.dbru = dbru;
  allocation.ploamu = ploamu;
  return allocation;
}

PloamMessage timing_message(Harness& h, uint32_t onu_id) {
  PloamMessage message{};
  for (uint8_t& byte : message) byte = uint8_t(h.random());
  message[0] = uint8_t(onu_id >> 8) & 0x03;
  message[1] = uint8_t(onu_id);
  return message;
}

// mostly one allocation, sometimes a short chain
unsigned chain_length(Harness& h, unsigned longest) {
  const unsigned roll = unsigned(h.random_below(100));
  unsigned count = 1;
  if (roll >= 50 && roll < 75) count = 2;
  else if (roll >= 75 && roll < 90) count = 3;
  else if (roll >= 90) count = 4 + unsigned(h.random_below(5));
  return std::min(count, longest);
}

uint32_t grant_size(Harness& h) {
  const unsigned roll = unsigned(h.random_below(100));
  if (roll < 5) return uint32_t(h.random_below(3));
  if (roll < 85) return 1 + uint32_t(h.random_below(16));
  return 17 + uint32_t(h.random_below(48));
}

// Words from the end of one burst's payload to the StartTime of the next,
// below which the PHY rejects the next as OVERLAP: the next burst's
// preamble, delimiter and laser lead, the lag of this one, and the 8W bits
// from one burst start to the next.
uint32_t spacing_words(const OnuUsEnv& env, unsigned repeats, unsigned next_repeats, uint32_t burst_words) {
  const UsConfig& config = env.config();
  const uint32_t window = (64 * (next_repeats + 1) + config.lead + config.lag + kUsWordBits - 1) / kUsWordBits;
  const int64_t starts = int64_t(8 * env.build().width) / kUsWordBits + 2 * (int64_t(next_repeats) - repeats) -
                         int64_t(burst_words);
  return uint32_t(std::max<int64_t>(window, starts));
}

// Two bursts of one allocation each in the first half of the frame, so
// that every window has ended long before the PSync of the frame after next.
std::vector<Allocation> two_bursts(Harness& h, const OnuUsEnv& env, const std::vector<uint32_t>& ids) {
  const uint32_t unit = env.rules().unit_words;
  const uint32_t half = env.frame_words() / 2;
  const unsigned profile_choices = std::min(4u, h.profiles());
  std::vector<Allocation> map;
  uint32_t cursor = 16 + uint32_t(h.random_below(half / 4));
  for (unsigned b = 0; b < 2; ++b) {
    const uint32_t start = (cursor + unit - 1) / unit;
    const uint32_t size = 1 + uint32_t(h.random_below(48));
    map.push_back(timing_structure(ids[h.random_below(ids.size())], start, size,
                                   unsigned(h.random_below(profile_choices)), h.random_below(2) == 0, false));
    const uint32_t words = 2 + unit * size;
    cursor = start * unit + words + (words + kUsCodewordWords - 1) / kUsCodewordWords * kUsParityWords + 24 +
             uint32_t(h.random_below(half / 4));
  }
  return map;
}

// a PSync position in words slipped by `slips` whose arrival offset
// slips + position reaches the next word, or stays in its own
unsigned psync_position(Harness& h, unsigned width, unsigned slips, bool carry) {
  return carry ? width - slips + unsigned(h.random_below(slips)) : unsigned(h.random_below(width - slips));
}

}  // namespace

// Burst timing under dense maps: every frame gives this ONU as many bursts
// as the PHY takes a frame, mostly of one or a few short allocations, with
// gaps near the smallest spacing so that some grants are rejected. Other
// ONUs' structures lie between them, and EQ_DELAY changes now and then. The
// run ends past +grants descriptors, and every issued burst must match the
// model to the bit, tx_en edges included.
HBL_TEST(onu_us_timing) {
  const uint64_t target = h.plusarg("grants", 10000);
  const std::clock_t cpu_start = std::clock();
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  SduSourceOptions options;
  options.width = unsigned(h.width());
  options.seed = h.random();
  options.latency_min = 1;
  options.latency_max = kSourceLatencyMax;

  const uint32_t build = bench.read(xgtc_reg(HBL_XGTC_BUILD_OFFSET));
  const unsigned alloc_ids = HBL_FIELD_GET(build, HBL_XGTC_BUILD_ALLOC_IDS);
  const unsigned tcont_count = std::min(4u, alloc_ids);
  const std::vector<uint32_t> indices = distinct(h, tcont_count, alloc_ids);
  const uint32_t max_sizes[] = {8, 64, 600, 40};
  for (unsigned i = 0; i < tcont_count; ++i) {
    TcontSource& queue = options.tconts[indices[i]];
    queue.min_size = 1;
    queue.max_size = max_sizes[i % 4];
    queue.port_ids = distinct(h, 1 + unsigned(h.random_below(3)), 0xFFFF);
    queue.backlog = 8;
  }

  OnuUsEnv env(bench, options);
  const uint32_t onu_id = uint32_t(h.random_below(kOnuIdBroadcast));
  bench.configure(bench.random_config(onu_id, distinct(h, 2, 0xFFFF)), 0);
  const std::vector<uint32_t> ids = distinct(h, tcont_count + 3, 1u << 14);
  for (unsigned i = 0; i < tcont_count; ++i) env.set_alloc_entry(indices[i], ids[i], false);
  const std::vector<uint32_t> foreign(ids.begin() + tcont_count, ids.end());

  // short preambles keep the bursts short, so the frame holds G of them
  std::vector<UsProfile> profiles;
  for (unsigned p = 0; p < h.profiles(); ++p) profiles.push_back(onu_profile(h, unsigned(h.random_below(4))));
  env.set_profiles(profiles);
  const unsigned fec_mask = unsigned(h.random_below(16));
  env.set_fec(fec_mask);
  env.set_laser(unsigned(h.random_below(256)), unsigned(h.random_below(256)));
  const uint64_t eq_delay_limit = 2 * kFrameBits;
  env.set_timing(HBL_RESPONSE_TIME_RESET, uint32_t(h.random_below(kFrameBits)));
  env.set_ind(uint32_t(h.random_below(256)));
  env.enable();
  env.ploam_default(timing_message(h, onu_id));
  for (unsigned m = 0; m < env.ploam_tx_depth(); ++m) env.ploam_send(timing_message(h, onu_id));

  // maps: G bursts a frame where they fit, within max_allocs allocations
  const uint32_t frame_words = env.frame_words();
  const uint32_t unit = env.rules().unit_words;
  const unsigned per_frame = h.max_grants();
  const unsigned allocs_per_frame = env.max_allocs();
  const unsigned profile_choices = std::min(4u, h.profiles());
  bench.line.add_noise(uint64_t(h.width()) * 300 + h.random_below(64));
  bench.send_quiet();
  bench.send_quiet();
  uint64_t planned = 0;
  unsigned frame_count = 0;
  while (planned < target) {
    std::vector<Allocation> map;
    uint32_t cursor = 16 + uint32_t(h.random_below(frame_words / 16));
    unsigned allocations = 0;
    unsigned previous_repeats = 0;
    uint32_t previous_words = 0;
    unsigned profile = unsigned(h.random_below(profile_choices));
    for (unsigned b = 0; b < per_frame && allocations < allocs_per_frame; ++b) {
      const unsigned repeats = env.config().profiles[profile].repeats;
      if (b > 0) {
        const uint32_t spacing = spacing_words(env, previous_repeats, repeats, previous_words);
        const unsigned roll = unsigned(h.random_below(100));
        if (roll < 6) {
          cursor += uint32_t(h.random_below(spacing + 1));
        } else if (roll < 92) {
          cursor += spacing + uint32_t(h.random_below(32));
        } else {
          cursor += spacing + uint32_t(h.random_below(frame_words / 40));
        }
      }
      if (h.random_below(4) == 0) {
        map.push_back(timing_structure(foreign[h.random_below(foreign.size())], uint32_t(h.random_below(frame_words / unit)),
                                       uint32_t(h.random_below(200)), unsigned(h.random_below(4)), false, false));
      }
      const unsigned room = allocs_per_frame - allocations - std::min(allocs_per_frame - allocations,
                                                                      per_frame - b - 1);
      const unsigned count = std::max(1u, std::min(chain_length(h, 12), room));
      const bool ploamu = h.random_below(8) == 0;
      cursor = (cursor + unit - 1) / unit * unit;
      uint32_t words = 2 + (ploamu ? 12 : 0);
      std::vector<Allocation> burst;
      for (unsigned k = 0; k < count; ++k) {
        const unsigned tcont = unsigned(h.random_below(tcont_count));
        const uint32_t size = grant_size(h);
        Allocation allocation = timing_structure(ids[tcont], k == 0 ? cursor / unit : kStartTimeChain, size, profile,
                                                 h.random_below(2) == 0, k == 0 && ploamu);
        allocation.fwi = h.random_below(10) == 0;
        burst.push_back(allocation);
        words += unit * size;
      }
      const bool fec = (fec_mask >> profile) & 1;
      const uint32_t parity = fec ? (words + kUsCodewordWords - 1) / kUsCodewordWords * kUsParityWords : 0;
      // the burst stays inside its upstream frame
      if (cursor + words + parity >= frame_words) break;
      map.insert(map.end(), burst.begin(), burst.end());
      allocations += count;
      ++planned;
      cursor += words + parity;
      previous_repeats = repeats;
      previous_words = words + parity;
      profile = unsigned(h.random_below(profile_choices));
    }
    env.send_map(map);
    ++frame_count;
  }

  // EQ_DELAY changes in the middle of a frame now and then, within two
  // frames, so that the PHY's grant queue and the descriptor FIFO never
  // fill. The env's quiet tail covers the first EQ_DELAY only, so quiet
  // frames for the largest are added to keep the line in sync until the
  // last burst.
  for (uint64_t i = 0; i < eq_delay_limit / kFrameBits; ++i) bench.send_quiet();
  env.start();
  h.set_watchdog(uint64_t(frame_count + 40) * 2 * kFrameBits / uint64_t(h.width()));
  const auto& frames = bench.line.frames();
  unsigned changes = 0;
  for (unsigned f = 8 + unsigned(h.random_below(16)); f + 4 < frame_count; f += 16 + unsigned(h.random_below(32))) {
    bench.run_to_middle(frames[2 + f]);
    env.change_eq_delay(uint32_t(h.random_below(eq_delay_limit)));
    ++changes;
  }
  env.run_out();
  env.finish();
  env.report("onu_us_timing");

  const OnuUsStats& stats = env.stats();
  const double cpu = double(std::clock() - cpu_start) / CLOCKS_PER_SEC;
  std::printf("onu_us_timing: %" PRIu64 " grants in %u frames (%" PRIu64 " planned), %" PRIu64
              " issued, rejected LATE %" PRIu64 " OVERLAP %" PRIu64 " BAD_FRAME %" PRIu64 " BAD_PROFILE %" PRIu64
              " FLUSHED %" PRIu64 "; outcomes SENT %" PRIu64 " UNDERRUN %" PRIu64 " ABANDONED %" PRIu64 "; %" PRIu64
              " bursts checked, %" PRIu64 " with first bit, both tx_en edges and every bit exact; %" PRIu64
              " SDUs rebuilt; %u EQ_DELAY changes; %.1f CPU s\n",
              stats.descriptors, frame_count, planned, stats.issued, stats.verdict_count(UsStatus::kLate),
              stats.verdict_count(UsStatus::kOverlap), stats.verdict_count(UsStatus::kBadFrame),
              stats.verdict_count(UsStatus::kBadProfile), stats.verdict_count(UsStatus::kFlushed), stats.sent,
              stats.underrun, stats.abandoned, stats.bursts_checked, stats.bursts_exact, stats.sdus, changes, cpu);

  if (stats.descriptors < target) {
    h.fail("onu_us_timing: " + std::to_string(stats.descriptors) + " grants, expected at least " +
           std::to_string(target));
  }
  if (stats.bursts_checked != stats.issued || stats.bursts_exact != stats.issued) {
    h.fail("onu_us_timing: " + std::to_string(stats.issued) + " issued bursts, " +
           std::to_string(stats.bursts_checked) + " checked, " + std::to_string(stats.bursts_exact) + " exact");
  }
  if (stats.sent * 4 < stats.descriptors * 3) {
    h.fail("onu_us_timing: stimulus sent only " + std::to_string(stats.sent) + " of " +
           std::to_string(stats.descriptors) + " grants");
  }
  if (stats.verdict_count(UsStatus::kOverlap) == 0 || stats.rejected == 0) {
    h.fail("onu_us_timing: stimulus gave no OVERLAP rejection");
  }
  if (stats.sdus == 0 || stats.ploams_fifo == 0 || stats.ploams_default == 0 || stats.dbrus == 0) {
    h.fail("onu_us_timing: stimulus gave no SDU, FIFO PLOAMu, default PLOAMu or DBRu");
  }
}

// Mode change after slips: the block locks in compatibility mode with the
// PSync well into the deserializer's word, so it slips s times, then a
// loss of signal puts it in hunt, SYNC_CTRL is written to internal mode
// with no line reset, and the line goes on with its PSync at bit o of the
// slipped words. Every burst after that must be timed from T = eW + s + o.
// The second round goes back to compatibility mode, slips on from the slips
// kept to a new s, and changes to internal mode again. One of the two
// internal locks has s + o of W or more and the other less. Each segment of
// the line is a candidate frame, two frames with two bursts each for this
// ONU, and a quiet frame that the next loss cuts 2,000 cycles after its
// PSync.
HBL_TEST(onu_slip_mode_change) {
  const std::clock_t cpu_start = std::clock();
  const unsigned width = unsigned(h.width());
  const unsigned offset = unsigned(h.random_below(width));
  OnuBench bench(h, offset);
  bench.serdes.set_slip_latency(1 + unsigned(h.random_below(16)));
  SduSourceOptions options;
  options.width = width;
  options.seed = h.random();
  options.latency_min = 1;
  options.latency_max = kSourceLatencyMax;
  const std::vector<uint32_t> indices = distinct(h, 2, bench.alloc_ids);
  for (unsigned i = 0; i < indices.size(); ++i) {
    TcontSource& queue = options.tconts[indices[i]];
    queue.max_size = i == 0 ? 64 : 600;
    queue.port_ids = distinct(h, 2, 0xFFFF);
  }
  OnuUsEnv env(bench, options);

  SyncConfig compat;
  compat.compat = true;
  compat.confirm_count = 1;
  compat.loss_count = 3;
  SyncConfig internal = compat;
  internal.compat = false;
  env.set_sync(compat);
  const uint32_t onu_id = uint32_t(h.random_below(kOnuIdBroadcast));
  bench.configure(bench.random_config(onu_id, {}), 0);
  const std::vector<uint32_t> ids = distinct(h, 2, 1u << 14);
  for (unsigned i = 0; i < indices.size(); ++i) env.set_alloc_entry(indices[i], ids[i], false);
  std::vector<UsProfile> profiles;
  for (unsigned p = 0; p < h.profiles(); ++p) profiles.push_back(onu_profile(h, unsigned(h.random_below(4))));
  env.set_profiles(profiles);
  env.set_fec(unsigned(h.random_below(16)));
  env.enable();

  // slips and PSync positions of the four segments
  const bool carry_first = h.random_below(2) == 0;
  const unsigned first_slips = width / 4 + unsigned(h.random_below(width / 2 + 1));
  unsigned second_slips = first_slips;
  while (second_slips == first_slips) second_slips = width / 4 + unsigned(h.random_below(width / 2 + 1));
  struct Segment {
    bool compat;
    unsigned position;  // of the PSync in the words as they arrive, before any slip of the segment
    unsigned slips;     // modulo W once the segment is in sync
    size_t first_frame = 0;
  };
  std::vector<Segment> segments = {
      {true, first_slips, first_slips},
      {false, psync_position(h, width, first_slips, carry_first), first_slips},
      {true, (second_slips + width - first_slips) % width, second_slips},
      {false, psync_position(h, width, second_slips, !carry_first), second_slips}};

  // the line: each gap moves the PSync from where the last segment left it
  bench.line.add_noise(uint64_t(width) * 300 + (first_slips + width - offset) % width);
  unsigned left_at = 0;
  for (size_t k = 0; k < segments.size(); ++k) {
    Segment& segment = segments[k];
    if (k > 0) {
      bench.line.add_noise(uint64_t(width) * (8 + h.random_below(8)) + (segment.position + width - left_at) % width);
    }
    segment.first_frame = bench.line.frames().size();
    bench.send_quiet();
    env.send_map(two_bursts(h, env, ids));
    env.send_map(two_bursts(h, env, ids));
    if (k + 1 < segments.size()) bench.send_quiet();
    left_at = segment.compat ? 0 : segment.position;
  }
  env.start();
  h.set_watchdog(uint64_t(bench.line.frames().size() + 8) * 2 * kFrameBits / width);

  const auto& frames = bench.line.frames();
  uint64_t slips_before = 0;
  std::vector<unsigned> offsets;
  for (size_t k = 0; k < segments.size(); ++k) {
    const Segment& segment = segments[k];
    const std::string where = "segment " + std::to_string(k) + (segment.compat ? ", compatibility" : ", internal") +
                              " mode, PSync at bit " + std::to_string(segment.position);
    bench.run_to_word(bench.serdes.word_of(frames[segment.first_frame + 1].line_bit) + 300);
    env.check_sync(where);
    const uint64_t slips = env.slips() - slips_before;
    const uint64_t wanted = segment.compat ? segment.position : 0;
    if (slips != wanted) {
      h.fail("onu_slip_mode_change: " + where + ": " + std::to_string(slips) + " slips, expected " +
             std::to_string(wanted));
    }
    const OnuUsEnv::FrameArrival synced = env.arrivals().back();
    const unsigned arrival_offset = synced.phase + synced.position;
    if (synced.phase != segment.slips || (!segment.compat && synced.position != segment.position)) {
      h.fail("onu_slip_mode_change: " + where + ": the sync frame is at bit " + std::to_string(synced.position) +
             " of words slipped by " + std::to_string(synced.phase) + ", the line was laid out for bit " +
             std::to_string(segment.compat ? 0 : segment.position) + " after " + std::to_string(segment.slips));
    }
    if (!segment.compat) offsets.push_back(arrival_offset);
    std::printf("onu_slip_mode_change: %s, in sync at edge %llu with d = %u + %u\n", where.c_str(),
                static_cast<unsigned long long>(synced.psync_edge), synced.phase, synced.position);
    if (k + 1 == segments.size()) break;

    // a loss in the quiet frame, and the next mode written while it lasts
    bench.run_to_word(bench.serdes.word_of(frames[segment.first_frame + 3].line_bit) + 2000);
    const uint64_t loss_edge = h.line_cycle();
    env.signal_loss(400);
    h.run_line_cycles(8);
    env.set_sync(segments[k + 1].compat ? compat : internal);
    if (h.line_cycle() + 16 > loss_edge + 400) {
      h.fail("onu_slip_mode_change: SYNC_CTRL write ended at edge " + std::to_string(h.line_cycle()) +
             ", too close to the end of the loss");
    }
    slips_before = env.slips();
  }

  env.run_out();
  env.finish();
  env.report("onu_slip_mode_change");

  const OnuUsStats& stats = env.stats();
  const uint64_t bursts = 4 * segments.size();
  const double cpu = double(std::clock() - cpu_start) / CLOCKS_PER_SEC;
  std::printf("onu_slip_mode_change: slips %u then %u, internal locks at d = %u and %u, %" PRIu64
              " issued, %" PRIu64 " exact; %.1f CPU s\n",
              first_slips, second_slips, offsets[0], offsets[1], stats.issued, stats.bursts_exact, cpu);
  if (stats.descriptors != bursts || stats.issued != bursts || stats.sent != bursts || stats.bursts_exact != bursts) {
    h.fail("onu_slip_mode_change: " + std::to_string(stats.descriptors) + " descriptors, " +
           std::to_string(stats.issued) + " issued, " + std::to_string(stats.sent) + " sent, " +
           std::to_string(stats.bursts_exact) + " exact, expected " + std::to_string(bursts) + " of each");
  }
  if (offsets.size() != 2 || (offsets[0] >= width) == (offsets[1] >= width)) {
    h.fail("onu_slip_mode_change: stimulus: the internal locks do not give one arrival offset below W and one above");
  }
}
