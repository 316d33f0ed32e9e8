#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <numeric>
#include <string>
#include <vector>

#include "common.h"
#include "harness.h"
#include "tod_model.h"
#include "tod_regs.h"
#include "us_env.h"

using namespace us;

namespace {

struct Setup {
  unsigned lead = 64, lag = 64;
  uint32_t issue_lead = 8192;
  uint32_t eq_delay = 1000;
  unsigned max_repeats = 3;
};

// registers first, so the timing registers hold for every frame of the line
void bring_up(UsEnv& env, const Setup& setup, const std::vector<UsProfile>* profiles = nullptr) {
  Harness& h = env.h;
  const unsigned phase = unsigned(h.random_below(4));
  env.set_laser(setup.lead, setup.lag);
  env.set_issue_lead(setup.issue_lead);
  env.set_eq_delay(setup.eq_delay);
  env.set_profile_count(env.build().profiles);
  env.set_profiles(profiles ? *profiles : random_profiles(h, env.build().profiles, setup.max_repeats));
  env.start_line(unsigned(h.random_below(unsigned(h.width()))), false, h.random(), phase);
  env.set_enable(true);
  env.lock();
}

uint64_t burst_bits(const UsEnv& env, const UsGrant& grant) {
  return us_burst_bits(grant, env.config().profiles[grant.profile % 8]);
}

// words from one start to the earliest next start the OVERLAP check allows
unsigned minimum_spacing(const UsEnv& env, const UsGrant& grant) {
  const UsConfig& config = env.config();
  const uint64_t window = burst_bits(env, grant) - 1 + config.lag + config.lead;
  const unsigned past_window = unsigned(window / kUsWordBits) + 1;
  return std::max(past_window, kMinSpacingWords * env.build().width / kUsWordBits);
}

void wait_verdicts(UsEnv& env, uint64_t max_cycles = 4000000) {
  const uint64_t limit = env.h.line_cycle() + max_cycles;
  while ((env.unanswered() > 0 || env.unsent() > 0) && env.h.line_cycle() < limit) env.h.run_line_cycles(16);
  if (env.unanswered() > 0 || env.unsent() > 0) {
    env.h.fail("us: verdicts still due after " + num(max_cycles) + " cycles");
  }
}

const UsEnv::VerdictRecord* verdict_of(const UsEnv& env, const UsGrant& grant) {
  const auto& log = env.verdict_log();
  for (size_t i = log.size(); i-- > 0;) {
    if (log[i].grant.tag == grant.tag && log[i].grant.seed == grant.seed) return &log[i];
  }
  return nullptr;
}

const UsEnv::OutcomeRecord* outcome_of(const UsEnv& env, unsigned tag) {
  const auto& log = env.outcome_log();
  for (size_t i = log.size(); i-- > 0;) {
    if (log[i].tag == tag) return &log[i];
  }
  return nullptr;
}

std::string verdict_name(const UsEnv& env, const UsGrant& grant) {
  const UsEnv::VerdictRecord* record = verdict_of(env, grant);
  return record ? us_status_name(record->status) : "none";
}

void expect_verdict(UsEnv& env, const UsGrant& grant, UsStatus status, const std::string& what) {
  const UsEnv::VerdictRecord* record = verdict_of(env, grant);
  if (!record || record->status != status) {
    env.h.fail("us: " + what + ": verdict " + verdict_name(env, grant) + " for " + grant.text() + ", the case needs " +
               us_status_name(status));
  }
}

// Ends a run: every grant answered, and every checked burst exact apart from
// those a flush cut, with at least `least` exact ones.
void close_run(UsEnv& env, const std::string& name, uint64_t least, bool cuts = false) {
  env.finish();
  env.report(name);
  if (env.h.plusarg("verdicts", 0) != 0) {
    for (const auto& record : env.verdict_log()) {
      std::printf("verdict %s at edge %" PRIu64 " for %s\n", us_status_name(record.status), record.edge,
                  record.grant.text().c_str());
    }
    for (const auto& record : env.outcome_log()) {
      std::printf("outcome %s%s at edge %" PRIu64 " for tag %u\n", us_status_name(record.status),
                  record.length_mismatch ? " length_mismatch" : "", record.edge, record.tag);
    }
  }
  const UsStats& stats = env.stats();
  const uint64_t excused = cuts ? stats.bursts_cut : 0;
  if (stats.bursts_exact + excused != stats.bursts_checked || stats.bursts_exact < least) {
    env.h.fail("us: " + name + ": " + num(stats.bursts_exact) + " of " + num(stats.bursts_checked) + " bursts exact, " +
               num(stats.bursts_cut) + " cut, at least " + num(least) + " exact needed");
  }
  if (!env.h.failed()) {
    std::printf("%s: every verdict, outcome, tx_data and tx_en bit equal to the model\n", name.c_str());
  }
}

// Time of day against tod_model, beside whatever else watches the outputs.
// A TOD_CTRL command is kept open over every edge of its access.
class TodWatch {
 public:
  explicit TodWatch(Harness& harness) : h(harness), model(harness.width()) {
    staged.incr = tod_model::nominal_increment(h.width());
    previous_ = h.on_line_outputs;
    h.on_line_outputs = [this](const LineOutputs& out) {
      if (previous_) previous_(out);
      observe(out);
    };
  }
  ~TodWatch() { h.on_line_outputs = previous_; }

  Harness& h;
  tod_model::TodModel model;
  tod_model::Staged staged;

  struct Seen {
    uint64_t sec = 0;
    uint32_t ns = 0;
    bool pps = false;
  };
  const Seen* seen(uint64_t edge) const {
    auto it = seen_.find(edge);
    return it == seen_.end() ? nullptr : &it->second;
  }

  void fail(const std::string& what) {
    if (faults_++ < 12) h.fail("tod: " + what);
  }

  void write(uint32_t address, uint32_t value) {
    if (h.apb_write(address, value)) fail("write of " + hex(value) + " to " + hex(address) + " ended with PSLVERR");
  }
  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (h.apb_read(address, value)) fail("read of " + hex(address) + " ended with PSLVERR");
    return value;
  }

  void stage_set(uint64_t sec, uint32_t ns) {
    write(kRegTodSetSecLo, uint32_t(sec));
    write(kRegTodSetSecHi, uint32_t(sec >> 32));
    write(kRegTodSetNs, ns);
    staged.set_sec = sec & tod_model::kSecMask;
    staged.set_ns = tod_model::stored_set_ns(ns);
  }
  void stage_step(uint32_t written) {
    write(kRegTodStep, written);
    staged.step = tod_model::stored_step(written);
    const uint32_t back = read(kRegTodStep);
    if (back != uint32_t(staged.step)) {
      fail("TOD_STEP written " + hex(written) + " reads " + hex(back) + ", expected " + hex(uint32_t(staged.step)));
    }
  }
  void stage_capture(uint64_t sfc) {
    write(kRegTodCapSfcLo, uint32_t(sfc));
    write(kRegTodCapSfcHi, uint32_t(sfc >> 32));
    staged.capture_sfc = sfc & tod_model::kSfcMask;
  }

  // first and last edge the command may have been applied at
  std::pair<uint64_t, uint64_t> command(uint32_t commands, const std::string& where) {
    const uint64_t first = h.line_cycle();
    model.begin_command(commands, staged, first);
    const bool error = h.apb_write(kRegTodCtrl, commands);
    const uint64_t last = h.line_cycle();
    if (error) fail(where + ": TOD_CTRL write ended with PSLVERR");
    if (!model.finish_command(!error)) {
      fail(where + ": TOD_CTRL " + hex(commands) + " between edges " + num(first) + " and " + num(last) +
           " shows at no edge as the model applies it; model: " + model.describe());
    }
    return {first, last};
  }

  // runs until one account is left, then gives t at the next edge
  bool settle(tod_model::Time& time, uint64_t& incr) {
    for (unsigned i = 0; i < 64 && model.accounts().size() > 1; ++i) h.run_line_cycles(1);
    if (model.accounts().size() != 1) {
      fail("accounts not narrowed to one: " + model.describe());
      return false;
    }
    time = model.accounts().front().time;
    incr = model.accounts().front().incr;
    return model.accounts().front().known;
  }

 private:
  void observe(const LineOutputs& out) {
    seen_[out.cycle] = {out.tod_sec, out.tod_ns, out.pps};
    while (seen_.size() > 8192) seen_.erase(seen_.begin());
    if (!model.edge(out.cycle, out.pps, out.tod_sec, out.tod_ns)) {
      fail("edge " + num(out.cycle) + ": pps " + num(out.pps) + " tod " + num(out.tod_sec) + " s " + num(out.tod_ns) +
           " ns, model: " + model.last_mismatch());
    }
  }

  std::function<void(const LineOutputs&)> previous_;
  std::map<uint64_t, Seen> seen_;
  unsigned faults_ = 0;
};

// The two clocks come back to the same phase every this many line edges, so
// an access started that many edges earlier takes exactly as long.
uint64_t phase_period(const Harness& h) {
  return h.pclk_period_ps() / std::gcd(h.line_period_ps(), h.pclk_period_ps());
}

// The start edge whose access, rehearsed whole phase periods earlier, ends
// latest with no later edge than `done` as the next one, or 0 when none did.
// Not every edge can end an access, as pclk is the slower clock.
uint64_t rehearse_start(UsEnv& env, uint64_t done, uint64_t shortest, uint64_t longest,
                        const std::function<void()>& access) {
  Harness& h = env.h;
  const uint64_t period = phase_period(h);
  uint64_t best = 0, best_done = 0;
  for (uint64_t guess = longest; guess >= shortest && guess > 0; --guess) {
    const uint64_t start = done - guess;
    const uint64_t rehearsal = start - period * (1 + guess - shortest);
    if (rehearsal < h.line_cycle()) continue;
    env.run_to_edge(rehearsal);
    access();
    const uint64_t ends = start + (h.line_cycle() - rehearsal);
    if (ends <= done && ends >= best_done) {
      best = start;
      best_done = ends;
    }
  }
  return best;
}

bool same_second_ns(const TodWatch::Seen* seen, const tod_model::Time& time) {
  return seen && seen->sec == time.sec && seen->ns == time.ns;
}

}  // namespace

// Loss of signal whose first lost word X is the first or the last word of a
// burst, or one edge either side, with grants queued behind it. With
// +before=48, X moves 48 edges earlier, so X + 48 falls on those edges.
HBL_TEST(probe_us_loss_edges) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  Setup setup;
  bring_up(env, setup);
  const UsBuild& build = env.build();
  const uint64_t before = h.plusarg("before", 0);
  const unsigned words = build.xgspon ? 500 : 120;

  for (unsigned at_last = 0; at_last < 2; ++at_last) {
    for (int delta = -1; delta <= 1; ++delta) {
      env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
      const FrameArrival frame = *env.newest_frame();
      const UsGrant burst =
          env.make_grant(frame, 40, words, unsigned(h.random_below(build.profiles)), h.random_below(2) != 0);
      env.submit(burst);
      unsigned start = 40 + minimum_spacing(env, burst) + 20;
      for (unsigned i = 0; i < 3; ++i) {
        const UsGrant grant = env.make_grant(frame, start, 1 + unsigned(h.random_below(30)),
                                             unsigned(h.random_below(build.profiles)), h.random_below(2) != 0);
        env.submit(grant);
        start += minimum_spacing(env, grant) + 20;
      }
      // far behind, so still queued at the loss
      for (unsigned i = 0; i < 3; ++i) {
        env.submit(env.make_grant(frame, build.frame_words() - 300 + 60 * i, 4, 0, false));
      }
      while (env.unsent() > 0) h.run_line_cycles(4);

      const int64_t u0 = env.burst_start(frame, burst.start);
      const int64_t u1 = u0 + int64_t(burst_bits(env, burst)) - 1;
      const uint64_t word_edge = uint64_t(env.timing().edge_of_bit(at_last ? u1 : u0));
      const uint64_t loss = word_edge + uint64_t(int64_t(delta)) - before;
      if (loss <= h.line_cycle()) {
        h.fail("us: stimulus: loss edge " + num(loss) + " already passed");
        continue;
      }
      const UsStats was = env.stats();
      env.run_to_edge(loss);
      env.set_signal(false);
      h.run_line_cycles(200);
      env.set_signal(true);
      h.run_line_cycles(kFlushEdges + 400);
      if (env.in_sync()) h.fail("us: stimulus: the model kept sync through the loss of signal");
      if (!env.drain(env.frame_edges() * 2)) h.fail("us: grants or bursts left after the loss at edge " + num(loss));
      const UsEnv::OutcomeRecord* outcome = outcome_of(env, burst.tag);
      const UsStats& now = env.stats();
      std::printf("probe_us_loss_edges: X at edge %" PRIu64 ", %s word of the burst at edge %" PRIu64
                  " %+d - %" PRIu64 ", outcome %s, %" PRIu64 " FLUSHED, %" PRIu64 " ABANDONED, %" PRIu64 " cut\n",
                  loss, at_last ? "last" : "first", word_edge, delta, before,
                  outcome ? us_status_name(outcome->status) : "none", now.flushed - was.flushed,
                  now.abandoned - was.abandoned, now.bursts_cut - was.bursts_cut);
      if (now.flushed - was.flushed < 3) h.fail("us: the grants queued behind the burst were not all FLUSHED");
      if (!outcome) h.fail("us: no outcome for the burst at the loss");
      env.lock();
    }
  }

  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env.newest_frame();
  const UsGrant after = env.make_grant(frame, 300, words, 0, true);
  env.submit(after);
  wait_verdicts(env);
  expect_verdict(env, after, UsStatus::kIssued, "burst after the last relock");
  close_run(env, "probe_us_loss_edges", 1, true);
}

// EQ_DELAY writes on both sides of the rule for the frame they apply to: an
// access completing one edge and no edge before the PSync edge P (applies to
// that frame) and one starting 64 cycles and one edge more after P (applies
// from the next). Grants of both frames are checked to the bit.
HBL_TEST(probe_us_eqd_edges) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  Setup setup;
  bring_up(env, setup);
  const UsBuild& build = env.build();

  // access lengths, rewriting the value in force away from any frame
  uint64_t longest = 0, shortest = UINT64_MAX;
  for (unsigned i = 0; i < 8; ++i) {
    env.wait_register_window();
    const uint64_t first = h.line_cycle();
    env.set_eq_delay(env.eq_delay());
    longest = std::max(longest, h.line_cycle() - first);
    shortest = std::min(shortest, h.line_cycle() - first);
    h.run_line_cycles(1 + h.random_below(40));
  }
  std::printf("probe_us_eqd_edges: EQ_DELAY accesses take %" PRIu64 " to %" PRIu64 " line edges\n", shortest,
              longest);

  struct Aim {
    bool applies;
    unsigned distance;
  };
  const Aim aims[] = {{true, 1}, {true, 0}, {false, 0}, {false, 1}, {true, 0}, {false, 0}};
  for (const Aim& aim : aims) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival current = *env.newest_frame();
    const uint64_t psync = current.psync_edge + env.frame_edges();
    const uint32_t value = setup.eq_delay + 1 + uint32_t(h.random_below(1200));
    uint64_t start = psync + 65 + aim.distance;
    if (aim.applies) {
      start = rehearse_start(env, psync - aim.distance, shortest, longest, [&]() { env.set_eq_delay(env.eq_delay()); });
      if (start == 0) start = psync - aim.distance - longest;
    }
    env.run_to_edge(start);
    const uint64_t first = h.line_cycle();
    env.set_eq_delay(value);
    const uint64_t last = h.line_cycle();

    env.run_to_frame(current.index + 1, kTableSettle + 40);
    const FrameArrival target = *env.newest_frame();
    if (target.psync_edge != psync) {
      h.fail("us: stimulus: frame at edge " + num(target.psync_edge) + ", not " + num(psync));
    }
    std::vector<UsGrant> grants;
    grants.push_back(env.make_grant(target, 40, 1 + unsigned(h.random_below(200)), 0, true));
    grants.push_back(env.make_grant(target, build.frame_words() / 2, 1 + unsigned(h.random_below(200)),
                                    unsigned(h.random_below(build.profiles)), false));
    for (const UsGrant& grant : grants) env.submit(grant);
    env.run_to_frame(current.index + 2, kTableSettle + 40);
    const FrameArrival next = *env.newest_frame();
    grants.push_back(env.make_grant(next, 40, 1 + unsigned(h.random_below(200)), 0, false));
    env.submit(grants.back());
    wait_verdicts(env);
    for (const UsGrant& grant : grants) expect_verdict(env, grant, UsStatus::kIssued, "grant around an EQ_DELAY write");
    const int64_t moved = env.frame_start(target) - env.frame_start(current);
    std::printf("probe_us_eqd_edges: EQ_DELAY %u from edge %" PRIu64 " to %" PRIu64 ", P %" PRIu64
                " (%s), upstream frame %" PRId64 " bits after the last one\n",
                value, first, last, psync, aim.applies ? "applies" : "applies from the next frame", moved);
    if (aim.applies && last > psync) h.fail("us: stimulus: access completed after P");
    if (aim.applies && last != psync - aim.distance) {
      std::printf("probe_us_eqd_edges: the access ended %" PRIu64 " edges early\n", psync - aim.distance - last);
    }
    if (!aim.applies && first < psync + 65) h.fail("us: stimulus: access started too early");
  }
  close_run(env, "probe_us_eqd_edges", 3 * 6);
}

// A full queue flushed by US_CTRL.enable written 0 and at once 1, with a
// second full map held on the request port, so the queue refills from the
// first edge the flush allows.
HBL_TEST(probe_us_queue_refill) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  Setup setup;
  setup.eq_delay = uint32_t(env.build().max_eqd_frames * kFrameBits);
  bring_up(env, setup);
  const UsBuild& build = env.build();
  const unsigned depth = build.queue_depth();

  std::vector<uint64_t> accepted;
  auto env_outputs = h.on_line_outputs;
  h.on_line_outputs = [&](const LineOutputs& out) {
    if (out.inputs.grant_req_valid && out.grant_req_ready) accepted.push_back(out.cycle);
    env_outputs(out);
  };

  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env.newest_frame();
  auto fill = [&]() {
    unsigned start = 40;
    for (unsigned i = 0; i < depth; ++i) {
      const UsGrant grant =
          env.make_grant(frame, start, 1 + unsigned(h.random_below(8)), i % build.profiles, i % 2 == 0);
      env.submit(grant);
      start += minimum_spacing(env, grant) + unsigned(h.random_below(8));
    }
    if (start >= build.frame_words()) h.fail("us: stimulus: the map does not fit in a frame");
  };
  fill();
  while (env.unsent() > 0 && h.line_cycle() < frame.psync_edge + env.frame_edges()) h.run_line_cycles(4);
  if (env.queued() != depth) h.fail("us: stimulus: " + num(env.queued()) + " grants queued, not " + num(depth));
  fill();
  h.run_line_cycles(200);
  if (env.unsent() != depth) h.fail("us: " + num(depth - env.unsent()) + " grants accepted with the queue full");

  const size_t verdicts_before = env.verdict_log().size();
  const uint64_t flush_from = h.line_cycle();
  env.set_enable(false);
  env.set_enable(true);
  const uint64_t enabled = h.line_cycle();
  wait_verdicts(env);

  uint64_t last_flushed = 0;
  unsigned flushed = 0;
  for (size_t i = verdicts_before; i < env.verdict_log().size(); ++i) {
    if (env.verdict_log()[i].status == UsStatus::kFlushed) {
      ++flushed;
      last_flushed = env.verdict_log()[i].edge;
    }
  }
  uint64_t first_refill = 0;
  for (uint64_t edge : accepted) {
    if (edge >= flush_from) {
      first_refill = edge;
      break;
    }
  }
  std::printf("probe_us_queue_refill: flush from edge %" PRIu64 ", enable 1 by edge %" PRIu64
              ", %u FLUSHED, last at edge %" PRIu64 ", first grant of the refill accepted at edge %" PRIu64 "\n",
              flush_from, enabled, flushed, last_flushed, first_refill);
  if (flushed < depth - 1) h.fail("us: " + num(flushed) + " FLUSHED verdicts for a queue of " + num(depth));
  if (enabled < last_flushed && first_refill > last_flushed + 2) {
    h.fail("us: grant_req_ready rose at edge " + num(first_refill) +
           ", more than 2 edges after the last FLUSHED verdict");
  }
  close_run(env, "probe_us_queue_refill", depth / 2);
}

// Forward SFC jumps of 256 - k that repeat the low byte of the frame k back
// in the table, for k from 1 to the oldest entry, each after a run of k
// frames in a low-byte range the table did not hold. The newest frame with a
// low byte times its grants, and the frame that left the table when the
// jumped one arrived is BAD_FRAME, even though the repeat removed a younger
// entry. Both grants are checked before the next frame arrives.
HBL_TEST(probe_us_sfc_alias) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  Setup setup;
  bring_up(env, setup);
  const unsigned table = env.build().table_frames();
  // low bytes this far on are held by no frame of the table
  constexpr uint64_t kFreshLow = 97;

  for (unsigned back = 1; back < table; ++back) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival before = *env.newest_frame();
    env.set_line_sfc((before.sfc + 1 + kFreshLow) & kFieldMask);
    env.run_to_frame(before.index + back, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    const FrameArrival& repeated = env.frames()[env.frames().size() - back];
    const uint64_t jumped = (repeated.sfc + 256) & kFieldMask;
    env.set_line_sfc(jumped);
    env.run_to_frame(frame.index + 1, kTableSettle + 40);
    const FrameArrival arrived = *env.newest_frame();
    if (arrived.sfc != jumped) h.fail("us: stimulus: the SFC did not jump to " + hex(jumped));
    // the frames after it repeat no low byte of the table either
    env.set_line_sfc((arrived.sfc + 1 + kFreshLow) & kFieldMask);

    // the frame that left the table, when its low byte is not held twice
    const auto& frames = env.frames();
    const FrameArrival& gone_frame = frames[frames.size() - 1 - table];
    bool gone_unique = true;
    for (size_t i = frames.size() - table; i < frames.size(); ++i) {
      gone_unique &= (frames[i].sfc & 0xFF) != (gone_frame.sfc & 0xFF);
    }

    // checked before the next frame arrives, while a table that kept the
    // oldest entry in place of the repeated one would still hold it
    UsGrant gone = env.make_grant(arrived, 1200, 10, 0, false);
    gone.sfc_low = unsigned(gone_frame.sfc & 0xFF);
    const UsGrant renewed = env.make_grant(arrived, 200, 40, 0, true);
    env.submit(gone);
    env.submit(renewed);
    wait_verdicts(env);
    const UsEnv::VerdictRecord* gone_verdict = verdict_of(env, gone);
    std::printf("probe_us_sfc_alias: jump from 0x%" PRIx64 " to 0x%" PRIx64 " repeats the low byte of %u back; "
                "the frame that left%s %s at edge %" PRIu64 ", the repeated low byte %s\n",
                frame.sfc, jumped, back, gone_unique ? "" : " (low byte held twice)", verdict_name(env, gone).c_str(),
                gone_verdict ? gone_verdict->edge : 0,
                verdict_name(env, renewed).c_str());
    if (gone_verdict && gone_verdict->edge >= arrived.psync_edge + env.frame_edges()) {
      h.fail("us: stimulus: the grant of the frame that left was checked after the next frame");
    }
    expect_verdict(env, renewed, UsStatus::kIssued, "grant of the repeated low byte");
    if (gone_unique) expect_verdict(env, gone, UsStatus::kBadFrame, "grant of the frame that left the table");
  }
  close_run(env, "probe_us_sfc_alias", table - 1);
}

// Bursts back to back at the smallest spacing the OVERLAP check allows over
// a whole upstream frame, through every profile with FEC on and off; short
// bursts at the 8W spacing first, then longer ones at their own minimum.
// Eight bursts within ISSUE_LEAD hold the builder, so some grants turn LATE
// at their deadline, each as the model gives it.
HBL_TEST(probe_us_min_spacing) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  const unsigned width = unsigned(h.width());
  Setup setup;
  setup.max_repeats = width == 64 ? 3 : 0;
  setup.lead = width == 64 ? 40 : 12;
  setup.lag = width == 64 ? 40 : 12;
  setup.issue_lead = kIssueLeadMin;
  bring_up(env, setup);
  const UsBuild& build = env.build();
  const unsigned tight = kMinSpacingWords * width / kUsWordBits;

  uint64_t submitted = 0;
  for (unsigned pass = 0; pass < 2; ++pass) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 40;
    for (unsigned i = 0; start + 2 < build.frame_words(); ++i) {
      const unsigned profile = i % build.profiles;
      const bool fec = (i / build.profiles) % 2 == 1;
      UsGrant grant = env.make_grant(frame, start, 1, profile, fec);
      if (pass == 0) {
        unsigned longest = 1;
        for (;;) {
          grant.length = longest + 1;
          if (minimum_spacing(env, grant) > tight) break;
          ++longest;
        }
        grant.length = 1 + unsigned(h.random_below(longest));
      } else {
        grant.length = 1 + unsigned(h.random_below(build.xgspon ? 160 : 60));
      }
      grant.length = std::min(grant.length, build.frame_words() - start);
      env.submit(grant);
      ++submitted;
      start += minimum_spacing(env, grant);
    }
    wait_verdicts(env);
  }
  const UsStats& stats = env.stats();
  std::printf("probe_us_min_spacing: %" PRIu64 " grants at the minimum spacing, %" PRIu64 " issued, %" PRIu64
              " LATE, %" PRIu64 " OVERLAP\n",
              submitted, stats.issued, stats.rejected[unsigned(UsStatus::kLate)],
              stats.rejected[unsigned(UsStatus::kOverlap)]);
  if (stats.rejected[unsigned(UsStatus::kOverlap)] != 0) h.fail("us: a grant at the minimum spacing was OVERLAP");
  close_run(env, "probe_us_min_spacing", submitted / 4);
}

// Packets one word short and one word long, ending in a beat with every
// number of kept lanes and in an empty TLAST beat, each followed by a whole
// packet whose burst must be bit exact.
HBL_TEST(probe_us_tlast_edges) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  Setup setup;
  bring_up(env, setup);
  const UsBuild& build = env.build();
  const unsigned lanes = build.lanes();

  std::map<unsigned, PacketPlan> plans;
  env.set_packet_chooser([&](const UsGrant& grant) {
    auto it = plans.find(grant.tag);
    if (it != plans.end()) return it->second;
    PacketPlan plan;
    plan.words = grant.length;
    return plan;
  });

  struct Case {
    unsigned tag;
    int extra;
    unsigned length;
    bool empty_last;
  };
  std::vector<Case> todo;
  for (unsigned rest = 0; rest < lanes; ++rest) {
    for (int extra : {-1, 1}) {
      for (bool empty_last : {false, true}) {
        todo.push_back({0, extra, lanes * (3 + unsigned(h.random_below(6))) + rest, empty_last});
      }
    }
  }
  std::vector<Case> cases;
  size_t next = 0;
  while (next < todo.size()) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 60;
    for (unsigned i = 0; i < 6 && next < todo.size(); ++i, ++next) {
      Case item = todo[next];
      const UsGrant faulty = env.make_grant(frame, start, item.length, unsigned(h.random_below(build.profiles)),
                                            h.random_below(2) != 0);
      // an empty TLAST beat follows only a packet that fills its last beat
      PacketPlan plan;
      plan.kind = item.extra < 0 ? PacketKind::kShort : PacketKind::kLong;
      plan.words = unsigned(int(item.length) + item.extra);
      plan.empty_last_beat = item.empty_last;
      plans[faulty.tag] = plan;
      item.tag = faulty.tag;
      cases.push_back(item);
      env.submit(faulty);
      start += minimum_spacing(env, faulty) + 200;
      const UsGrant whole =
          env.make_grant(frame, start, 1 + unsigned(h.random_below(4 * lanes)), 0, h.random_below(2) != 0);
      env.submit(whole);
      start += minimum_spacing(env, whole) + 200;
    }
    wait_verdicts(env);
  }
  env.drain(env.frame_edges() * 2);
  for (const Case& item : cases) {
    const UsEnv::OutcomeRecord* outcome = outcome_of(env, item.tag);
    const UsStatus wanted = item.extra < 0 ? UsStatus::kUnderrun : UsStatus::kSent;
    if (!outcome || outcome->status != wanted || !outcome->length_mismatch) {
      h.fail("us: packet of " + num(item.length) + std::string(item.extra < 0 ? " - 1" : " + 1") + " words: outcome " +
             (outcome ? us_status_name(outcome->status) : "none") + (outcome && outcome->length_mismatch ? "*" : "") +
             ", expected " + us_status_name(wanted) + " with length_mismatch");
    }
  }
  std::printf("probe_us_tlast_edges: %zu packets one word off, %u lanes a beat\n", cases.size(), lanes);
  close_run(env, "probe_us_tlast_edges", cases.size() * 2);
}

// Bursts across the wrap of the 2^26 upstream-bit time base, densely enough
// that the wrap falls in the issue lead, the window or the payload of some
// of them wherever the block started counting; a long burst spans it.
HBL_TEST(probe_us_wrap) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  Setup setup;
  bring_up(env, setup);
  const UsBuild& build = env.build();
  const int64_t wrap_bit = int64_t(1) << 26;
  const uint64_t wrap_edge = uint64_t(env.timing().first_edge_at(wrap_bit));
  const uint64_t from = wrap_edge - 2 * env.frame_edges();
  while (h.line_cycle() + 4096 < from) h.run_line_cycles(4096);
  env.run_to_edge(from);

  uint64_t spanning = 0;
  for (unsigned round = 0; round < 3; ++round) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 40;
    while (start + 400 < build.frame_words()) {
      const int64_t u0 = env.burst_start(frame, start);
      unsigned length = 1 + unsigned(h.random_below(build.xgspon ? 120 : 30));
      if (u0 < wrap_bit - 2000 && u0 + 8000 > wrap_bit) {
        length = 300;
        ++spanning;
      }
      const UsGrant grant =
          env.make_grant(frame, start, length, unsigned(h.random_below(build.profiles)), h.random_below(2) != 0);
      env.submit(grant);
      start += minimum_spacing(env, grant) + unsigned(h.random_below(build.xgspon ? 60 : 15));
    }
  }
  std::printf("probe_us_wrap: upstream bit 2^26 at edge %" PRIu64 ", %" PRIu64 " bursts span it\n", wrap_edge,
              spanning);
  if (spanning == 0) h.fail("us: stimulus: no burst spans upstream bit 2^26");
  close_run(env, "probe_us_wrap", 100);
}

// Profile bank commits with a grant checked two edges and one edge before
// the commit's access starts (old bank), and 0 to 16 edges after the first
// edge after it completes (new bank); then a grant accepted before the
// commit and checked after it (new bank). A check inside the access
// may take either bank, which the environment does not model, so the cases
// stop at its ends. Each burst is checked to the bit.
HBL_TEST(probe_us_commit_edges) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  Setup setup;
  bring_up(env, setup);
  const UsBuild& build = env.build();

  // PROFILE_BANK written 0 takes the path of a commit and commits nothing
  uint64_t longest = 0, shortest = UINT64_MAX;
  for (unsigned i = 0; i < 8; ++i) {
    h.run_line_cycles(h.random_below(30));
    const uint64_t first = h.line_cycle();
    env.write(kRegProfileBank, 0);
    longest = std::max(longest, h.line_cycle() - first);
    shortest = std::min(shortest, h.line_cycle() - first);
  }
  std::printf("probe_us_commit_edges: PROFILE_BANK writes take %" PRIu64 " to %" PRIu64 " edges\n", shortest,
              longest);

  // check edges two and one before the access starts, and from the first
  // edge after it completes on
  const int offsets[] = {-2, -1, 0, 1, 2, 4, 8, 16, -1, 0};
  for (int offset : offsets) {
    const uint64_t exact_before = env.stats().bursts_exact;
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    env.write_shadow_profiles(random_profiles(h, build.profiles, 3));
    const uint64_t commit_at = h.line_cycle() + 3 * phase_period(h);
    env.run_to_edge(commit_at - 2 * phase_period(h));
    env.write(kRegProfileBank, 0);
    const uint64_t took = h.line_cycle() - (commit_at - 2 * phase_period(h));
    const uint64_t check = offset < 0 ? commit_at - uint64_t(-offset) : commit_at + took + uint64_t(offset);
    const UsGrant grant = env.make_grant(frame, 200 + unsigned(h.random_below(2000)),
                                         1 + unsigned(h.random_below(100)), unsigned(h.random_below(build.profiles)),
                                         h.random_below(2) != 0);
    env.submit(grant, check - kCheckLatency);
    env.run_to_edge(commit_at);
    const unsigned before = env.active_bank();
    env.commit_profiles();
    wait_verdicts(env);
    const UsEnv::VerdictRecord* record = verdict_of(env, grant);
    env.drain(env.frame_edges());
    std::printf("probe_us_commit_edges: commit access from edge %" PRIu64 " (next edge %" PRIu64
                " by its rehearsal), grant accepted at edge %" PRIu64 " for a check at edge %" PRIu64
                ", verdict %s at edge %" PRIu64 ", active bank %u then %u, burst %s\n",
                commit_at, commit_at + took, check - kCheckLatency, check, verdict_name(env, grant).c_str(),
                record ? record->edge : 0, before, env.active_bank(),
                env.stats().bursts_exact > exact_before ? "exact" : "not exact");
    expect_verdict(env, grant, UsStatus::kIssued, "grant checked next to a commit");
  }

  // accepted before the commit and checked long after it, behind a grant
  // that waits for its issue time: the bank at the check edge
  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env.newest_frame();
  env.write_shadow_profiles(random_profiles(h, build.profiles, 3));
  const UsGrant head = env.make_grant(frame, build.frame_words() / 2, 10, 0, false);
  const UsGrant held = env.make_grant(frame, build.frame_words() / 2 + 400, 10, 1 % build.profiles, true);
  env.submit(head);
  env.submit(held);
  while (env.unsent() > 0) h.run_line_cycles(1);
  h.run_line_cycles(kCheckLatency + 4);
  const uint64_t commit_at = h.line_cycle();
  env.commit_profiles();
  wait_verdicts(env);
  const UsEnv::VerdictRecord* record = verdict_of(env, held);
  std::printf("probe_us_commit_edges: grant accepted before the commit at edge %" PRIu64 ", verdict %s at edge %" PRIu64
              "\n",
              commit_at, verdict_name(env, held).c_str(), record ? record->edge : 0);
  expect_verdict(env, head, UsStatus::kIssued, "grant checked before the commit");
  expect_verdict(env, held, UsStatus::kIssued, "grant accepted before the commit and checked after it");
  close_run(env, "probe_us_commit_edges", sizeof offsets / sizeof offsets[0] + 2);
}

// Steps of -1 ns, +1 ns and of the clamp value, written exactly and beyond
// it, applied at the one edge where they cross a second boundary or just do
// not. Each access start is swept over the edges around that edge, so some
// access applies the step there whatever edge of its access the block uses;
// seconds at 0 and at 2^48 - 1 take the wrap as well. Every edge's pps,
// tod_sec and tod_ns are checked against the model.
HBL_TEST(probe_tod_steps) {
  h.set_watchdog(~uint64_t(0) / 2);
  TodWatch watch(h);
  // a disarm changes no time, so it measures the access
  uint64_t longest = 0;
  for (unsigned i = 0; i < 6; ++i) {
    const auto edges = watch.command(tod_model::kDisarm, "disarm");
    longest = std::max(longest, edges.second - edges.first);
    h.run_line_cycles(h.random_below(20));
  }

  struct Case {
    uint32_t written;
    uint32_t boundary_ns;  // t0 at the edge after the critical one, 1e9 for the next second's 0
  };
  const Case cases[] = {
      {0xFFFFFFFFu, tod_model::kNsPerSecond},
      {1u, tod_model::kNsPerSecond - 1},
      {999999000u, 1000000u},
      {0x7FFFFFFFu, 1000000u},
      {999999001u, 1000000u},
      {uint32_t(-999999000), 999999000u},
      {0x80000000u, 999999000u},
      {uint32_t(-999999001), 999999000u},
  };
  const uint64_t lead_edges = 2 * longest + 200;
  unsigned index = 0;
  for (const Case& item : cases) {
    watch.stage_step(item.written);
    const int64_t step = watch.staged.step;
    unsigned hits = 0;
    for (uint64_t offset = 0; offset <= longest + 1; ++offset, ++index) {
      // the time reaches the boundary lead_edges after the set applies
      uint64_t second = h.random() & tod_model::kSecMask;
      if (index % 3 == 1) second = 0;
      if (index % 3 == 2) second = tod_model::kSecMask;
      const uint64_t incr = watch.model.accounts().front().incr;
      const unsigned __int128 travel = (unsigned __int128)(lead_edges) * incr;
      const uint64_t whole_ns = uint64_t(travel >> tod_model::kFracBits);
      const uint64_t boundary = item.boundary_ns;
      tod_model::Time target;
      target.sec = boundary >= tod_model::kNsPerSecond ? (second + 1) & tod_model::kSecMask : second;
      target.ns = uint32_t(boundary % tod_model::kNsPerSecond);
      uint64_t set_ns = boundary - whole_ns;
      uint64_t set_sec = second;
      if (boundary < whole_ns) h.fatal("tod: stimulus: boundary too close to the second");
      if (set_ns >= tod_model::kNsPerSecond) {
        set_ns -= tod_model::kNsPerSecond;
        set_sec = (second + 1) & tod_model::kSecMask;
      }
      watch.stage_set(set_sec, uint32_t(set_ns));
      watch.command(tod_model::kSet, "set");
      tod_model::Time now;
      uint64_t in_force = 0;
      if (!watch.settle(now, in_force)) break;

      // t0 at each later edge without the step
      uint64_t edge = h.line_cycle();
      tod_model::Time at = now;
      uint64_t guard = 0;
      while (!(at.sec == target.sec && at.ns == target.ns) && guard++ < 4 * lead_edges) {
        at = tod_model::add_units(at, in_force);
        ++edge;
      }
      if (guard >= 4 * lead_edges) {
        watch.fail("stimulus: the set time never reaches " + num(target.sec) + " s " + num(target.ns) + " ns");
        break;
      }
      const uint64_t critical = edge - 1;
      tod_model::Time before_critical = now;
      for (uint64_t e = h.line_cycle(); e < critical; ++e) {
        before_critical = tod_model::add_units(before_critical, in_force);
      }
      if (critical < h.line_cycle() + offset + 2) {
        watch.fail("stimulus: critical edge " + num(critical) + " too close");
        break;
      }
      h.run_line_cycles(critical - offset - h.line_cycle());
      watch.command(tod_model::kStep, "step " + hex(item.written));
      h.run_line_cycles(4);
      const tod_model::Time stepped = tod_model::add_ns(at, step);
      if (same_second_ns(watch.seen(critical), before_critical) && same_second_ns(watch.seen(critical + 1), stepped)) {
        ++hits;
      }
      h.run_line_cycles(8);
    }
    std::printf("probe_tod_steps: TOD_STEP %s (%" PRId64 " ns) applied at the critical edge in %u of %" PRIu64
                " accesses\n",
                hex(item.written).c_str(), step, hits, longest + 2);
    if (hits == 0) watch.fail("step " + hex(item.written) + " never applied at the critical edge of its access");
  }
  if (!h.failed()) std::printf("probe_tod_steps: pps, tod_sec and tod_ns equal to the model at every edge\n");
}

// A capture armed for the SFC of the frame being received: the arm's access
// is swept from well before the PSync edge P, across it and across the PSBd
// that carries the SFC. Armed before P the frame is compared; armed after
// its SFC was decoded it is not; in between either. The two accesses armed
// more than 64 cycles before P must give the exact time. Then the signal is
// lost a few edges after the PSync of a frame armed for, which ends the
// capture done, with the exact time, or missed.
HBL_TEST(probe_tod_capture_now) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  TodWatch watch(h);
  const unsigned width = unsigned(h.width());

  env.start_line(unsigned(h.random_below(width)), false, h.random(), 0);
  size_t fed = 0;
  uint64_t lost_at = 0;
  auto env_rx = h.rx_source;
  h.rx_source = [&](uint64_t cycle, uint64_t& data, bool& sd) {
    const bool was_in_sync = env.in_sync();
    env_rx(cycle, data, sd);
    if (was_in_sync && !env.in_sync()) {
      lost_at = cycle;
      watch.model.sync_lost(cycle);
    }
    while (fed < env.frames().size()) {
      const FrameArrival& frame = env.frames()[fed++];
      if (frame.in_sync) {
        watch.model.frame(frame.psync_edge, frame.sfc, unsigned(frame.arrival - int64_t(frame.psync_edge) * width));
      }
    }
  };
  if (!env.lock()) h.fatal("tod: no sync");
  watch.stage_set(h.random() & tod_model::kSecMask, uint32_t(h.random_below(tod_model::kNsPerSecond)));
  watch.command(tod_model::kSet, "set");

  uint64_t longest = 0;
  for (unsigned i = 0; i < 6; ++i) {
    const auto edges = watch.command(tod_model::kDisarm, "disarm");
    longest = std::max(longest, edges.second - edges.first);
  }

  std::vector<int64_t> offsets = {-200, -100};
  for (int64_t o = -2; o <= int64_t(longest) + 2; ++o) offsets.push_back(o);
  for (int64_t o : {8, 16, 24, 32, 48, 64, 96}) offsets.push_back(int64_t(longest) + o);
  unsigned compared = 0, not_compared = 0, exact = 0;
  for (int64_t offset : offsets) {
    env.run_to_frame(env.newest_frame()->index + 1, 400);
    const FrameArrival current = *env.newest_frame();
    const uint64_t psync = current.psync_edge + env.frame_edges();
    const uint64_t sfc = (current.sfc + 1) & kFieldMask;
    watch.stage_capture(sfc);
    env.run_to_edge(uint64_t(int64_t(psync) - int64_t(longest) + offset));
    const auto edges = watch.command(tod_model::kArm, "arm");
    env.run_to_edge(psync + 3000);

    const uint32_t status = watch.read(kRegTodCapStatus);
    tod_model::Time captured;
    const uint32_t sec_low = watch.read(kRegTodCapSecLo);
    const uint32_t sec_high = watch.read(kRegTodCapSecHi);
    captured.sec = uint64_t(sec_low) | (uint64_t(sec_high & HBL_TOD_CAP_SEC_HI_SEC_MASK) << 32);
    captured.ns = watch.read(kRegTodCapNs);
    const uint32_t frac = watch.read(kRegTodCapFrac);
    const bool raised = (watch.read(kRegIrqStatus) & kEvTodCapture) != 0;
    const size_t agree = watch.model.filter([&](const tod_model::Account& a) {
      return a.capture.armed == bool(status & kCapArmed) && a.capture.done == bool(status & kCapDone) &&
             a.capture.missed == bool(status & kCapMissed) && a.capture.raised == raised;
    });
    if (agree == 0) {
      watch.fail("arm from edge " + num(edges.first) + " to " + num(edges.second) + ", P " + num(psync) +
                 ": TOD_CAP_STATUS " + hex(status) + " TOD_CAPTURE " + num(raised) +
                 "; model: " + watch.model.describe());
    }
    bool time_exact = false;
    if (status & kCapDone) {
      ++compared;
      time_exact = watch.model.filter([&](const tod_model::Account& a) {
        return a.capture.captured.sec == captured.sec && a.capture.captured.ns == captured.ns &&
               uint32_t(a.capture.captured.frac >> 12) == frac;
      }) != 0;
      exact += time_exact;
      if (edges.second + 64 <= psync && !time_exact) {
        watch.fail("capture armed by edge " + num(edges.second) + ", P " + num(psync) + ": time " + num(captured.sec) +
                   " s " + num(captured.ns) + " ns frac " + hex(frac) + " equals no account; model: " +
                   watch.model.describe());
      }
    } else {
      ++not_compared;
    }
    if ((status & kCapDone) == 0 && edges.second <= psync) {
      watch.fail("arm completed at edge " + num(edges.second) + ", before P " + num(psync) +
                 ", but the frame was not compared");
    }
    if ((status & kCapDone) && edges.first >= psync + tod_model::kDecodeEdges) {
      watch.fail("arm started at edge " + num(edges.first) + ", " + num(edges.first - psync) +
                 " edges after P, but the frame was compared");
    }
    std::printf("probe_tod_capture_now: arm from edge P%+" PRId64 " to P%+" PRId64 ": status %s%s\n",
                int64_t(edges.first) - int64_t(psync), int64_t(edges.second) - int64_t(psync), hex(status).c_str(),
                (status & kCapDone) ? (time_exact ? ", time exact" : ", time not the model's") : "");
    // disarmed and cleared whatever the outcome, so the model and the block
    // start the next frame alike
    watch.command(tod_model::kDisarm, "disarm");
    if (raised) watch.write(kRegIrqStatus, kEvTodCapture);
    watch.model.clear_raised();
  }
  std::printf("probe_tod_capture_now: %u compared, %u not compared, %u with the model's time\n", compared,
              not_compared, exact);
  if (compared == 0 || not_compared == 0) watch.fail("stimulus: the sweep did not reach both sides");

  // loss of signal after the PSync of the frame armed for, the last case
  // past the decode window
  unsigned done_at_loss = 0, missed_at_loss = 0;
  for (uint64_t after : {1, 3, 6, 12, 24, 40, 56, 63, 80}) {
    env.run_to_frame(env.newest_frame()->index + 1, 400);
    const FrameArrival current = *env.newest_frame();
    const uint64_t psync = current.psync_edge + env.frame_edges();
    watch.stage_capture((current.sfc + 1) & kFieldMask);
    watch.command(tod_model::kArm, "arm");
    env.run_to_edge(psync + after);
    lost_at = 0;
    env.set_signal(false);
    env.run_to_edge(psync + after + 300);
    env.set_signal(true);
    env.run_to_edge(psync + 3000);

    const uint32_t status = watch.read(kRegTodCapStatus);
    tod_model::Time captured;
    const uint32_t sec_low = watch.read(kRegTodCapSecLo);
    const uint32_t sec_high = watch.read(kRegTodCapSecHi);
    captured.sec = uint64_t(sec_low) | (uint64_t(sec_high & HBL_TOD_CAP_SEC_HI_SEC_MASK) << 32);
    captured.ns = watch.read(kRegTodCapNs);
    const uint32_t frac = watch.read(kRegTodCapFrac);
    const bool raised = (watch.read(kRegIrqStatus) & kEvTodCapture) != 0;
    const std::string where = "loss of sync at edge " + num(lost_at) + ", P " + num(psync);
    if (lost_at <= psync) {
      watch.fail("stimulus: " + where + ", not after P");
      break;
    }
    const uint64_t distance = lost_at - psync;
    const size_t agree = watch.model.filter([&](const tod_model::Account& a) {
      return a.capture.armed == bool(status & kCapArmed) && a.capture.done == bool(status & kCapDone) &&
             a.capture.missed == bool(status & kCapMissed) && a.capture.raised == raised;
    });
    if (agree == 0) {
      watch.fail(where + ": TOD_CAP_STATUS " + hex(status) + " TOD_CAPTURE " + num(raised) +
                 "; model: " + watch.model.describe());
    }
    const bool done = (status & kCapDone) != 0, missed = (status & kCapMissed) != 0;
    if (done == missed || (status & kCapArmed) || !raised) {
      watch.fail(where + ": TOD_CAP_STATUS " + hex(status) + " TOD_CAPTURE " + num(raised) +
                 ", expected done or missed, raised");
    }
    if (!done && distance >= tod_model::kDecodeEdges) {
      watch.fail(where + ": " + num(distance) + " edges after P, but the frame was not compared");
    }
    bool time_exact = false;
    if (done) {
      time_exact = watch.model.filter([&](const tod_model::Account& a) {
        return a.capture.captured.sec == captured.sec && a.capture.captured.ns == captured.ns &&
               uint32_t(a.capture.captured.frac >> 12) == frac;
      }) != 0;
      if (!time_exact) {
        watch.fail(where + ": time " + num(captured.sec) + " s " + num(captured.ns) + " ns frac " + hex(frac) +
                   " equals no account; model: " + watch.model.describe());
      }
    }
    done_at_loss += done;
    missed_at_loss += missed;
    std::printf("probe_tod_capture_now: loss of sync at edge P+%" PRIu64 ": status %s%s\n", distance,
                hex(status).c_str(), done ? (time_exact ? ", time exact" : ", time not the model's") : "");

    if (raised) watch.write(kRegIrqStatus, kEvTodCapture);
    if (!env.lock()) h.fatal("tod: no sync after the loss of signal");
    watch.model.clear_raised();
  }
  std::printf("probe_tod_capture_now: loss of sync after P: %u done, %u missed\n", done_at_loss, missed_at_loss);
  if (!h.failed()) std::printf("probe_tod_capture_now: capture status and every edge of the time equal to the model\n");
}
