#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "common.h"
#include "harness.h"
#include "us_env.h"

using namespace us;

namespace {

constexpr uint32_t kRegCdcStatus = HBL_CDC_STATUS_OFFSET;
constexpr uint32_t kRegId = HBL_ID_OFFSET;
constexpr uint32_t kCdcLineStopped = HBL_CDC_STATUS_LINE_STOPPED_MASK;
constexpr uint32_t kCdcStopped = HBL_CDC_STATUS_STOPPED_MASK;
constexpr unsigned kStopDetectPclk = 32;

uint64_t span_mask(int64_t base, unsigned width, int64_t lo, int64_t hi) {
  lo = std::max(lo, base);
  hi = std::min(hi, base + int64_t(width) - 1);
  if (lo > hi) return 0;
  const unsigned count = unsigned(hi - lo + 1);
  const unsigned shift = unsigned(base + int64_t(width) - 1 - hi);
  const uint64_t ones = count == 64 ? ~uint64_t(0) : ((uint64_t(1) << count) - 1);
  return ones << shift;
}

PacketPlan whole_packet(const UsGrant& grant) {
  PacketPlan plan;
  plan.words = grant.length;
  return plan;
}

const FrameArrival& frame_with_index(const UsEnv& env, uint64_t index) {
  for (const FrameArrival& frame : env.frames()) {
    if (frame.index == index) return frame;
  }
  return env.frames().back();
}

const FrameArrival* frame_with_sfc(const UsEnv& env, unsigned sfc_low, uint64_t before_edge) {
  const FrameArrival* found = nullptr;
  for (const FrameArrival& frame : env.frames()) {
    if (frame.in_sync && (frame.sfc & 0xFF) == sfc_low && frame.psync_edge < before_edge) found = &frame;
  }
  return found;
}

void expect_last(Harness& h, const UsEnv& env, UsStatus status, const std::string& what) {
  if (env.verdict_log().empty() || env.verdict_log().back().status != status) {
    const std::string seen = env.verdict_log().empty() ? "none" : us_status_name(env.verdict_log().back().status);
    h.fail("us: " + what + ": verdict " + seen + ", the case needs " + us_status_name(status));
  }
}

void wait_verdicts(UsEnv& env) {
  while (env.unanswered() > 0 || env.unsent() > 0) env.h.run_line_cycles(16);
}

// what a run must reach by its end
struct Least {
  bool all_exact = true;  // every checked burst exact
  uint64_t exact = 0;
  uint64_t checked = 0;
  uint64_t issued = 0;
};

// Ends a run: every grant answered and every packet taken, the report
// printed under `what` unless `report` is false, and the bursts as `least`
// asks.
void finish_bursts(UsEnv& env, const std::string& what, const Least& least, bool report = true) {
  env.finish();
  if (report) env.report(what);
  const UsStats& stats = env.stats();
  if ((least.all_exact && stats.bursts_exact != stats.bursts_checked) || stats.bursts_exact < least.exact ||
      stats.bursts_checked < least.checked || stats.issued < least.issued) {
    env.h.fail("us: " + what + ": " + num(stats.bursts_exact) + " of " + num(stats.bursts_checked) +
               " bursts exact, " + num(stats.issued) + " issued; needs " +
               (least.all_exact ? std::string("all exact") : num(least.exact) + " exact") + ", " +
               num(least.checked) + " checked, " + num(least.issued) + " issued");
  }
}

// Upstream traffic with a UsEnv in charge, or with the checks below in charge
// across a loss, a clock stop or a line reset. The watch runs in both modes
// and keeps its own record of every issued burst, so the bursts in flight at
// the switch are checked to their end.
class Rig {
 public:
  explicit Rig(Harness& harness) : h(harness) {}
  ~Rig() {
    h.rx_source = nullptr;
    h.us_source = nullptr;
    h.on_line_outputs = nullptr;
    h.on_line_cycle = nullptr;
  }

  Harness& h;
  std::unique_ptr<UsEnv> env;

  // modes
  bool own = false;          // own checks and stimulus instead of the env's
  bool allow_cut = false;    // bursts may be cut from loss_edge on
  uint64_t loss_edge = UINT64_MAX;
  uint64_t zero_from = UINT64_MAX;
  bool en_zero_from_loss = false;
  bool sd_low = false;
  unsigned invert_psyncs = 0;  // PSyncs of the next frames sent inverted
  uint64_t last_inverted_edge = 0;
  std::function<void(const LineOutputs&)> on_edge;

  // own stimulus
  std::deque<UsGrant> to_drive;
  struct Expected {
    unsigned tag;
    std::vector<UsStatus> allowed;
  };
  std::deque<Expected> expected_verdicts;
  uint64_t verdicts_seen = 0, outcomes_seen = 0;
  std::vector<std::pair<UsStatus, uint64_t>> own_verdicts;  // status, edge
  std::vector<std::pair<UsStatus, uint64_t>> own_outcomes;

  // grants submitted in env mode, by tag, for the payload lengths
  std::vector<UsGrant> grants;

  void make_env(unsigned phase) {
    env.reset();
    env = std::make_unique<UsEnv>(h);
    env->set_packet_chooser(whole_packet);
    env_rx_ = h.rx_source;
    env_inputs_ = h.us_source;
    env_outputs_ = h.on_line_outputs;
    phase_ = phase;
    h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) { rx(cycle, data, sd); };
    h.us_source = [this](uint64_t cycle, LineInputs& in) { inputs(cycle, in); };
    h.on_line_outputs = [this](const LineOutputs& out) { outputs(out); };
  }

  void submit(const UsGrant& grant, uint64_t not_before = 0) {
    grants.push_back(grant);
    if (own) {
      to_drive.push_back(grant);
    } else {
      env->submit(grant, not_before);
    }
  }

  // own mode: every grant accepted and without a verdict is FLUSHED
  void take_over() {
    own = true;
    if (env->unsent() > 0) h.fail("us: stimulus: grants not yet accepted at the switch");
    const size_t verdicts = env->verdict_log().size();
    const size_t accepted = grants.size() - env->unsent();
    for (size_t i = verdicts; i < accepted; ++i) {
      expected_verdicts.push_back({grants[i].tag, {UsStatus::kFlushed}});
    }
  }

  size_t open_bursts() const { return bursts_.size(); }
  uint64_t packets_owed() const { return issued_ - tlasts_; }
  bool quiet() const {
    return to_drive.empty() && expected_verdicts.empty() && bursts_.empty() && packets_owed() == 0;
  }
  bool run_until_quiet(uint64_t max_cycles) {
    const uint64_t limit = h.line_cycle() + max_cycles;
    while (!quiet() && h.line_cycle() < limit) h.run_line_cycles(64);
    if (!quiet()) {
      h.fail("us: not quiet after " + num(max_cycles) + " cycles: " + num(to_drive.size()) + " grants to drive, " +
             num(expected_verdicts.size()) + " verdicts due, " + num(bursts_.size()) + " bursts open, " +
             num(packets_owed()) + " packets owed");
    }
    return quiet();
  }

  uint64_t cut_bursts() const { return cut_count_; }
  uint64_t last_flushed_edge() const { return last_flushed_edge_; }

 private:
  struct Burst {
    UsBurstPlan plan;
    uint64_t ordinal = 0;
    BitString seen;
    uint64_t cut_edge = UINT64_MAX;
    bool rose = false;
    bool finalized = false;
    bool outcome_seen = false;
    UsStatus outcome = UsStatus::kSent;
    UsStatus expected = UsStatus::kSent;
    uint64_t window_end_edge = 0;
  };

  void rx(uint64_t cycle, uint64_t& data, bool& sd) {
    if (env_rx_) env_rx_(cycle, data, sd);
    const unsigned width = unsigned(h.width());
    if (invert_psyncs > 0 && env && !env->frames().empty() && env->frames().back().psync_edge == cycle &&
        invert_left_ == 0) {
      invert_left_ = 64;
      invert_from_ = env->frames().back().position;
      --invert_psyncs;
      last_inverted_edge = cycle;
    }
    if (invert_left_ > 0) {
      const unsigned count = std::min(invert_left_, width - invert_from_);
      data ^= span_mask(0, width, invert_from_, invert_from_ + count - 1);
      invert_left_ -= count;
      invert_from_ = 0;
    }
    if (sd_low) sd = false;
  }

  void inputs(uint64_t cycle, LineInputs& in) {
    if (!own) {
      if (env_inputs_) env_inputs_(cycle, in);
      return;
    }
    in.tx_strobe = !h.xgspon() && (cycle & 3) == phase_;
    if (h.line_reset()) {
      in.grant_req_valid = false;
      in.s_axis_tvalid = false;
      return;
    }
    if (!grant_held_) {
      in.grant_req_valid = false;
      if (!to_drive.empty()) {
        in.grant_req = to_drive.front().pack();
        in.grant_req_valid = true;
        grant_held_ = true;
      }
    }
    if (beat_held_) return;
    in.s_axis_tvalid = false;
    in.s_axis_tlast = false;
    in.s_axis_tkeep = 0;
    if (packets_owed() == 0) return;
    const unsigned lanes = 2 * unsigned(h.width()) / kUsWordBits;
    const unsigned length = packet_lengths_[tlasts_];
    const unsigned left = length > words_current_ ? length - words_current_ : 0;
    const unsigned count = std::min(left, lanes);
    for (unsigned j = 0; j < lanes; ++j) in.s_axis_tdata[lanes - 1 - j] = uint32_t(h.random());
    in.s_axis_tkeep = count == 0 ? 0 : ((1u << count) - 1) << (lanes - count);
    in.s_axis_tlast = left <= lanes;
    in.s_axis_tvalid = true;
    beat_held_ = true;
  }

  void outputs(const LineOutputs& out) {
    if (!own && env_outputs_) env_outputs_(out);
    if (on_edge) on_edge(out);
    if (h.line_reset() || !env) return;
    watch(out);
  }

  void watch(const LineOutputs& out) {
    const uint64_t edge = out.cycle;
    const LineInputs& in = out.inputs;
    const unsigned lanes = 2 * unsigned(h.width()) / kUsWordBits;

    // grants and beats shown and not yet taken stay on the bus
    grant_held_ = in.grant_req_valid && !out.grant_req_ready;
    beat_held_ = in.s_axis_tvalid && !out.s_axis_tready;
    if (own && in.grant_req_valid && out.grant_req_ready) {
      const UsGrant grant = UsGrant::unpack(in.grant_req);
      if (!to_drive.empty()) to_drive.pop_front();
      expected_verdicts.push_back({grant.tag, {}});
    }
    if (own && out.grant_req_ready && edge >= flush_ready_from_ && ready_high_.size() < 64) {
      ready_high_.push_back(edge);
    }

    // payload
    if (in.s_axis_tvalid && out.s_axis_tready) {
      const unsigned count = unsigned(__builtin_popcount(in.s_axis_tkeep));
      if (tlasts_ >= issued_) {
        h.fail("us: beat accepted at edge " + num(edge) + " with no packet owed");
      } else {
        for (unsigned j = 0; j < count; ++j) {
          packet_words_[tlasts_].push_back({in.s_axis_tdata[lanes - 1 - j], edge});
        }
        words_current_ += count;
        if (in.s_axis_tlast) {
          ++tlasts_;
          words_current_ = 0;
        }
      }
    }
    if (own && out.s_axis_tready && packets_owed() == 0 && !(in.s_axis_tvalid && in.s_axis_tlast)) {
      h.fail("us: s_axis_tready high at edge " + num(edge) + " with no packet owed");
    }

    if (out.grant_rsp_valid) response(out);
    transmit(out);
    for (Burst& burst : bursts_) {
      if (!burst.finalized && edge > burst.window_end_edge) finalize(burst);
    }
    while (!bursts_.empty() && bursts_.front().finalized && bursts_.front().outcome_seen) bursts_.pop_front();
  }

  UsProfile profile_for(const UsGrant& grant) const {
    return env->config().profiles[grant.profile % 8];
  }

  const UsGrant* grant_by_tag(unsigned tag) const {
    for (size_t i = grants.size(); i-- > 0;) {
      if (grants[i].tag == tag) return &grants[i];
    }
    return nullptr;
  }

  void response(const LineOutputs& out) {
    const UsResponse response = UsResponse::unpack(out.grant_rsp);
    const uint64_t edge = out.cycle;
    if (us_is_verdict(response.status)) {
      ++verdicts_seen;
      if (own) {
        own_verdicts.push_back({response.status, edge});
        if (expected_verdicts.empty()) {
          h.fail(std::string("us: verdict ") + us_status_name(response.status) + " tag " + num(response.tag) +
                 " at edge " + num(edge) + " with none due");
        } else {
          const Expected expected = expected_verdicts.front();
          expected_verdicts.pop_front();
          const bool allowed = expected.allowed.empty() ||
                               std::find(expected.allowed.begin(), expected.allowed.end(), response.status) !=
                                   expected.allowed.end();
          if (!allowed) {
            report_check(response, edge);
          }
          if (response.tag != expected.tag || !allowed) {
            h.fail(std::string("us: verdict ") + us_status_name(response.status) + " tag " + num(response.tag) +
                   " at edge " + num(edge) + ", expected tag " + num(expected.tag) +
                   (expected.allowed.empty() ? "" : std::string(" ") + us_status_name(expected.allowed.front())));
          }
          if (response.length_mismatch) h.fail("us: length_mismatch set on a verdict at edge " + num(edge));
          if (response.status == UsStatus::kFlushed) last_flushed_edge_ = edge;
        }
      }
      if (response.status == UsStatus::kIssued) issued(response.tag, edge);
      return;
    }
    ++outcomes_seen;
    Burst* burst = nullptr;
    for (Burst& candidate : bursts_) {
      if (!candidate.outcome_seen) {
        burst = &candidate;
        break;
      }
    }
    if (!burst) {
      if (own) h.fail(std::string("us: outcome ") + us_status_name(response.status) + " at edge " + num(edge) +
                      " with no burst waiting");
      return;
    }
    burst->outcome_seen = true;
    burst->outcome = response.status;
    if (!own) return;
    own_outcomes.push_back({response.status, edge});
    if (response.tag != burst->plan.grant.tag) {
      h.fail("us: outcome tag " + num(response.tag) + " at edge " + num(edge) + ", expected " +
             num(burst->plan.grant.tag));
    }
    if (tlasts_ <= burst->ordinal) h.fail("us: outcome at edge " + num(edge) + " before the packet's TLAST");
    if (response.length_mismatch != (packet_words_[burst->ordinal].size() != burst->plan.grant.length)) {
      h.fail("us: length_mismatch " + num(response.length_mismatch) + " on the outcome at edge " + num(edge));
    }
    if (response.status == UsStatus::kAbandoned) {
      if (!allow_cut) h.fail("us: ABANDONED outcome at edge " + num(edge) + " with no flush");
      if (!burst->finalized && burst->cut_edge == UINT64_MAX) burst->cut_edge = edge;
    } else if (!burst->finalized) {
      h.fail(std::string("us: outcome ") + us_status_name(response.status) + " at edge " + num(edge) +
             " before the window ended");
    }
    if (burst->finalized) check_outcome(*burst);
  }

  void report_check(const UsResponse& response, uint64_t edge) {
    const UsGrant* grant = grant_by_tag(response.tag);
    const FrameArrival* frame = grant ? frame_with_sfc(*env, grant->sfc_low, edge) : nullptr;
    if (!frame) {
      h.fail(std::string("us: verdict ") + us_status_name(response.status) + " at edge " + num(edge) +
             " for a grant of no frame in sync");
      return;
    }
    const int64_t u0 = env->burst_start(*frame, grant->start);
    const int64_t issue = u0 - int64_t(env->config().lead) - int64_t(env->config().issue_lead);
    h.fail(std::string("us: verdict ") + us_status_name(response.status) + " at edge " + num(edge) + " for " +
           grant->text() + ": u0 " + num(uint64_t(u0)) + ", I " + num(uint64_t(issue)) + ", tau " +
           num(uint64_t(env->timing().tau(int64_t(edge)))));
  }

  void issued(unsigned tag, uint64_t edge) {
    const UsGrant* grant = grant_by_tag(tag);
    if (!grant) {
      h.fail("us: ISSUED verdict for unknown tag " + num(tag));
      return;
    }
    packet_lengths_.push_back(grant->length);
    packet_words_.emplace_back();
    const FrameArrival* frame = frame_with_sfc(*env, grant->sfc_low, edge);
    if (!frame) {
      h.fail("us: ISSUED verdict at edge " + num(edge) + " for a grant of a frame not received in sync");
      ++issued_;
      return;
    }
    Burst burst;
    burst.ordinal = issued_++;
    burst.plan = us_plan_burst(*grant, profile_for(*grant), env->burst_start(*frame, grant->start),
                               env->config().lead, env->config().lag);
    burst.seen.append_bytes(std::vector<uint8_t>((burst.plan.bits + 7) / 8, 0).data(), (burst.plan.bits + 7) / 8);
    burst.window_end_edge = uint64_t(env->timing().edge_of_bit(burst.plan.window_last()));
    bursts_.push_back(std::move(burst));
  }

  void transmit(const LineOutputs& out) {
    const UsTiming& timing = env->timing();
    const uint64_t edge = out.cycle;
    if (!timing.takes_word(int64_t(edge))) return;
    const unsigned width = unsigned(h.width());
    const int64_t base = timing.tau(int64_t(edge));
    const int64_t top = base + int64_t(width) - 1;
    uint64_t en_all = 0, data_all = 0;
    const bool past_loss = allow_cut && edge >= loss_edge;
    const bool zero_now = allow_cut && edge >= zero_from;
    const bool en_forced = past_loss && en_zero_from_loss;
    for (Burst& burst : bursts_) {
      const UsBurstPlan& plan = burst.plan;
      if (plan.window_first() > top || plan.window_last() < base) continue;
      const uint64_t en_mask = span_mask(base, width, plan.window_first(), plan.window_last());
      const uint64_t data_mask = span_mask(base, width, plan.u0, plan.u1);
      const uint64_t en = out.tx_en & en_mask;
      if (burst.cut_edge == UINT64_MAX && en == en_mask && !zero_now && !en_forced) {
        burst.rose = true;
        en_all |= en_mask;
        data_all |= data_mask;
        if (data_mask) {
          const int64_t lo = std::max(base, plan.u0);
          const int64_t hi = std::min(top, plan.u1);
          const unsigned count = unsigned(hi - lo + 1);
          const uint64_t value = out.tx_data >> unsigned(top - hi);
          burst.seen.overwrite(uint64_t(lo - plan.u0), count == 64 ? value : value & ((uint64_t(1) << count) - 1),
                               count);
        }
        continue;
      }
      if (burst.cut_edge == UINT64_MAX) {
        if (!past_loss) {
          if (own_faults_++ < 10) {
            h.fail("us: tx_en " + hex(out.tx_en) + " at edge " + num(edge) + " expected " + hex(en_mask) +
                   " within the window of " + plan.grant.text());
          }
          continue;
        }
        burst.cut_edge = edge;
        ++cut_count_;
      }
      // with tx_en forced, the bits may go on until X + 48
      if (en_forced && !zero_now) data_all |= data_mask;
    }
    if ((out.tx_en & ~en_all) != 0 || (out.tx_data & ~data_all) != 0) {
      if (own_faults_++ < 10) {
        h.fail("us: transmit word at edge " + num(edge) + " (upstream bits " + num(uint64_t(base)) + "): tx_en " +
               hex(out.tx_en) + " tx_data " + hex(out.tx_data) + ", expected tx_en " + hex(en_all) +
               (zero_now ? " (X + 48 passed)" : "") + (en_forced ? " (tx_en forced)" : ""));
      }
    }
  }

  void finalize(Burst& burst) {
    burst.finalized = true;
    const UsBurstPlan& plan = burst.plan;
    const UsPayloadResult payload = us_evaluate_payload(env->timing(), plan, packet_words_[burst.ordinal]);
    const BitString expected = us_burst_bitstring(plan, payload.sent);
    uint64_t compare = plan.bits;
    if (burst.cut_edge != UINT64_MAX) {
      const int64_t cut_bit = env->timing().tau(int64_t(burst.cut_edge)) - plan.u0;
      compare = uint64_t(std::clamp<int64_t>(cut_bit, 0, int64_t(plan.bits)));
    }
    for (uint64_t bit = 0; bit < compare; ++bit) {
      if (expected.bit(bit) != burst.seen.bit(bit)) {
        h.fail("us: tx_data of " + plan.grant.text() + " differs at burst bit " + num(bit) + " (u0 " +
               num(uint64_t(plan.u0)) + ", " + num(plan.bits) + " bits" +
               (burst.cut_edge != UINT64_MAX ? ", cut at edge " + num(burst.cut_edge) : std::string()) + ")");
        break;
      }
    }
    const bool abandoned = burst.cut_edge != UINT64_MAX || !burst.rose;
    burst.expected = abandoned ? UsStatus::kAbandoned : payload.outcome;
    if (burst.outcome_seen) check_outcome(burst);
  }

  void check_outcome(const Burst& burst) {
    if (!own) return;
    if (burst.outcome != burst.expected) {
      h.fail(std::string("us: outcome ") + us_status_name(burst.outcome) + " for " + burst.plan.grant.text() +
             ", expected " + us_status_name(burst.expected) +
             (burst.cut_edge != UINT64_MAX ? " (tx_en cut at edge " + num(burst.cut_edge) + ")" : ""));
    }
  }

 public:
  // the flush of the loss at `edge`: ready stays low until the last FLUSHED
  // verdict due now
  // X is known to lie between `first` and `last`
  void start_loss(uint64_t first, uint64_t last, bool en_zero) {
    allow_cut = true;
    loss_edge = first;
    zero_from = last == UINT64_MAX ? last : last + kFlushEdges;
    en_zero_from_loss = en_zero;
    flush_ready_from_ = zero_from;
  }
  void set_loss_last(uint64_t last) {
    zero_from = last + kFlushEdges;
    flush_ready_from_ = zero_from;
  }
  // grant_req_ready low from X + 48 to the last FLUSHED verdict
  void check_flush_ready() {
    for (uint64_t edge : ready_high_) {
      if (edge <= last_flushed_edge_) {
        h.fail("us: grant_req_ready high at edge " + num(edge) + " in the flush, last FLUSHED verdict at edge " +
               num(last_flushed_edge_));
        break;
      }
    }
    ready_high_.clear();
  }
  void end_loss() {
    allow_cut = false;
    loss_edge = UINT64_MAX;
    zero_from = UINT64_MAX;
    flush_ready_from_ = UINT64_MAX;
  }

 private:
  std::function<void(uint64_t, uint64_t&, bool&)> env_rx_;
  std::function<void(uint64_t, LineInputs&)> env_inputs_;
  std::function<void(const LineOutputs&)> env_outputs_;
  unsigned phase_ = 0;
  unsigned invert_left_ = 0;
  unsigned invert_from_ = 0;
  bool grant_held_ = false;
  bool beat_held_ = false;
  uint64_t issued_ = 0;
  uint64_t tlasts_ = 0;
  unsigned words_current_ = 0;
  std::vector<unsigned> packet_lengths_;
  std::vector<std::vector<UsPayloadWord>> packet_words_;
  std::deque<Burst> bursts_;
  uint64_t cut_count_ = 0;
  uint64_t own_faults_ = 0;
  uint64_t last_flushed_edge_ = 0;
  uint64_t flush_ready_from_ = UINT64_MAX;
  std::vector<uint64_t> ready_high_;
};

struct Setup {
  unsigned lead = 64, lag = 64;
  uint32_t issue_lead = 8192;
  uint32_t eq_delay = 1000;
  uint32_t response = kResponseReset;
  unsigned max_repeats = 3;
  bool compat = false;
};

// registers then the line, so that the timing registers apply to every frame
void bring_up(UsEnv& env, const Setup& setup, unsigned phase, uint64_t first_sfc,
              const std::vector<UsProfile>* profiles = nullptr) {
  Harness& h = env.h;
  env.set_laser(setup.lead, setup.lag);
  env.set_issue_lead(setup.issue_lead);
  env.set_eq_delay(setup.eq_delay);
  env.set_response_time(setup.response);
  env.set_profile_count(env.build().profiles);
  env.set_profiles(profiles ? *profiles : random_profiles(h, env.build().profiles, setup.max_repeats));
  env.start_line(unsigned(h.random_below(unsigned(h.width()))), setup.compat, first_sfc, phase);
  env.set_enable(true);
  env.lock();
}

// SFCs whose low bytes keep clear of the last `frames` of the old line
uint64_t disjoint_sfc(Harness& h, uint64_t old_newest) {
  const uint64_t low = ((old_newest & 0xFF) + 64 + h.random_below(64)) & 0xFF;
  return (h.random() & kFieldMask & ~uint64_t(0xFF)) | low;
}

unsigned spacing_words(const UsEnv& env, const UsGrant& grant) {
  const UsConfig& config = env.config();
  const uint64_t bits = us_burst_bits(grant, config.profiles[grant.profile % 8]) + config.lead + config.lag;
  return std::max(unsigned(bits / kUsWordBits) + 2, kMinSpacingWords * env.build().width / kUsWordBits);
}

// grants of the newest frame: a long burst first, then short ones later in
// the frame that stay queued until their issue time
void queue_traffic(Rig& rig, const FrameArrival& frame, unsigned long_words, unsigned queued) {
  UsEnv& env = *rig.env;
  Harness& h = rig.h;
  const UsBuild& build = env.build();
  unsigned start = 40;
  UsGrant first = env.make_grant(frame, start, long_words, 0, true);
  rig.submit(first);
  start += spacing_words(env, first) + 10;
  for (unsigned i = 0; i < queued && start < build.frame_words() - 200; ++i) {
    const UsGrant grant =
        env.make_grant(frame, start, 1 + unsigned(h.random_below(40)), unsigned(h.random_below(build.profiles)),
                       h.random_below(2) != 0);
    rig.submit(grant);
    start += spacing_words(env, grant) + unsigned(h.random_below(build.frame_words() / (4 * queued + 4)));
  }
}

// one grant driven by the rig alone; returns the verdict
UsStatus own_single(Rig& rig, const UsGrant& grant) {
  Harness& h = rig.h;
  const size_t before = rig.own_verdicts.size();
  rig.submit(grant);
  const uint64_t limit = h.line_cycle() + 20000;
  while (rig.own_verdicts.size() == before && h.line_cycle() < limit) h.run_line_cycles(4);
  if (rig.own_verdicts.size() == before) {
    h.fail("us: no verdict for " + grant.text());
    return UsStatus::kIssued;
  }
  return rig.own_verdicts.back().first;
}

// a new environment on a new line after a loss or reset, with the block's
// registers written again; the grants of the old line are rejected and a
// burst goes out bit exactly
void relock_and_send(Rig& rig, const Setup& setup, unsigned phase, unsigned old_sfc_low, bool write_disable) {
  Harness& h = rig.h;
  rig.sd_low = true;
  if (write_disable && h.apb_write(kRegUsCtrl, 0)) h.fail("us: US_CTRL write ended with PSLVERR");
  rig.run_until_quiet(200000);
  h.run_line_cycles(200);
  const uint64_t old_newest = rig.env && rig.env->newest_frame() ? rig.env->newest_frame()->sfc : old_sfc_low;
  rig.own = false;
  rig.make_env(phase);
  rig.sd_low = false;
  UsEnv& env = *rig.env;
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kFull);
  bring_up(env, setup, phase, disjoint_sfc(h, old_newest));
  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env.newest_frame();
  UsGrant stale = env.make_grant(frame, 100, 8, 0, false);
  stale.sfc_low = old_sfc_low;
  rig.submit(stale);
  wait_verdicts(env);
  expect_last(h, env, UsStatus::kBadFrame, "grant of a frame of the old line after the relock");
  const UsGrant burst = env.make_grant(frame, 300, 150, 0, true);
  rig.submit(burst);
  wait_verdicts(env);
  expect_last(h, env, UsStatus::kIssued, "burst after the relock");
  Least least;
  least.all_exact = false;
  least.exact = 1;
  finish_bursts(env, "burst after the relock", least, false);
}

}  // namespace

// Loss of sync (rx_sd low, or +loss=frame for missing PSyncs) with one burst
// in flight and grants queued behind it; a grant of an old frame during hunt;
// relock and a bit-exact burst.
HBL_TEST(us_loss) {
  Rig rig(h);
  h.set_watchdog(~uint64_t(0) / 2);
  const unsigned phase = unsigned(h.random_below(4));
  const bool frame_loss = h.plusarg("frame_loss", 0) != 0;
  const unsigned ratio = h.xgspon() ? 1 : 4;
  const unsigned long_words = h.xgspon() ? 3000 : 1200;
  const unsigned first_start = 40;
  // the middle of the long burst falls three frames after its own frame, on
  // the third PSync that the frame-loss case leaves out
  Setup setup;
  setup.eq_delay =
      uint32_t(3 * kFrameBits - kResponseReset - ratio * (kUsWordBits * first_start + 16 * long_words));
  rig.make_env(phase);
  UsEnv* env = rig.env.get();
  env->set_duty(Duty::kFull);
  env->set_expect_no_underrun(true);
  bring_up(*env, setup, phase, h.random());

  env->run_to_frame(env->newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env->newest_frame();
  queue_traffic(rig, frame, long_words, 10);
  while (env->unsent() > 0) h.run_line_cycles(8);

  const int64_t u0 = env->burst_start(frame, first_start);
  const int64_t middle = u0 + int64_t(long_words) * 16;
  uint64_t loss_edge = uint64_t(env->timing().first_edge_at(middle));
  if (frame_loss) {
    env->run_to_edge(frame.psync_edge + env->frame_edges() - 300);
    rig.invert_psyncs = 3;
    loss_edge = frame.psync_edge + 3 * env->frame_edges();
    env->run_to_edge(loss_edge);
    std::printf("us_loss: PSyncs missing up to edge %llu, burst from upstream bit %lld, middle at edge %llu\n",
                static_cast<unsigned long long>(loss_edge), static_cast<long long>(u0),
                static_cast<unsigned long long>(env->timing().first_edge_at(middle)));
  } else {
    env->run_to_edge(loss_edge);
    rig.sd_low = true;
  }
  if (env->unanswered() < 2) h.fail("us: stimulus: fewer than two grants queued at the loss");
  rig.take_over();
  rig.start_loss(loss_edge, loss_edge, false);
  const size_t flushed = rig.expected_verdicts.size();
  h.run_line_cycles(kFlushEdges + 400);
  if (frame_loss && rig.last_inverted_edge != loss_edge) {
    h.fail("us: stimulus: third PSync inverted at edge " + num(rig.last_inverted_edge) + ", expected " +
           num(loss_edge));
  }
  rig.check_flush_ready();
  if (!rig.expected_verdicts.empty()) h.fail("us: " + num(rig.expected_verdicts.size()) + " grants not FLUSHED");
  rig.run_until_quiet(100000);
  if (rig.cut_bursts() < 1) h.fail("us: the burst in flight was not cut");
  std::printf("us_loss: %zu grants flushed, last at edge %llu\n", flushed,
              static_cast<unsigned long long>(rig.last_flushed_edge()));

  // hunt: a grant of a frame received before the loss is BAD_FRAME
  rig.end_loss();
  const UsGrant stale = env->make_grant(frame, 2000, 4, 0, false);
  const UsStatus status = own_single(rig, stale);
  if (status != UsStatus::kBadFrame) {
    h.fail(std::string("us: grant of a frame before the loss: ") + us_status_name(status) + ", expected BAD_FRAME");
  }
  rig.sd_low = false;
  relock_and_send(rig, setup, phase, unsigned(frame.sfc & 0xFF), true);
  std::printf("us_loss: done at edge %llu\n", static_cast<unsigned long long>(h.line_cycle()));
}

// The line clock stopped in the middle of a burst: the force shows in
// CDC_STATUS within 32 pclk cycles, tx_en is 0 at every edge after the
// restart, the burst is ABANDONED and the queued grants FLUSHED, and the
// line relocks to a bit-exact burst.
HBL_TEST(us_clock_stop) {
  Rig rig(h);
  h.set_watchdog(~uint64_t(0) / 2);
  const unsigned phase = unsigned(h.random_below(4));
  Setup setup;
  rig.make_env(phase);
  UsEnv* env = rig.env.get();
  env->set_duty(Duty::kFull);
  env->set_expect_no_underrun(true);
  bring_up(*env, setup, phase, h.random());
  const UsBuild& build = env->build();

  env->run_to_frame(env->newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env->newest_frame();
  const unsigned long_words = build.xgspon ? 3000 : 1200;
  queue_traffic(rig, frame, long_words, 8);
  while (env->unsent() > 0) h.run_line_cycles(8);
  const int64_t u0 = env->burst_start(frame, 40);
  const uint64_t stop_edge = uint64_t(env->timing().first_edge_at(u0 + int64_t(long_words) * 16));
  env->run_to_edge(stop_edge);
  if (env->unanswered() < 2) h.fail("us: stimulus: fewer than two grants queued at the stop");

  // stop between edges and watch the force arrive
  rig.take_over();
  h.run_time_ps(h.line_period_ps() / 4);
  h.set_line_clock_running(false);
  const uint64_t last_edge = h.line_cycle();
  const uint64_t stop_pclk = h.pclk_cycle();
  uint64_t seen_at = 0;
  uint32_t cdc = 0;
  while (h.pclk_cycle() < stop_pclk + 200) {
    if (h.apb_read(kRegCdcStatus, cdc)) h.fail("us: CDC_STATUS read ended with PSLVERR");
    if ((cdc & kCdcLineStopped) && seen_at == 0) seen_at = h.pclk_cycle();
  }
  if (seen_at == 0) {
    h.fail("us: CDC_STATUS.line_stopped not set while the line clock is stopped");
  } else if (seen_at > stop_pclk + kStopDetectPclk + 3) {
    h.fail("us: CDC_STATUS.line_stopped set " + num(seen_at - stop_pclk) + " pclk cycles after the last line edge");
  }
  if (!(cdc & kCdcStopped)) h.fail("us: CDC_STATUS.stopped not set during the stop");
  if (h.line_cycle() != last_edge) h.fail("us: line edges while the clock is stopped");

  // restart: every edge from the first is lost signal and tx_en 0
  h.set_line_clock_running(true);
  const uint64_t restart_edge = h.line_cycle();
  rig.start_loss(restart_edge, restart_edge, true);
  h.run_line_cycles(kFlushEdges + 400);
  rig.check_flush_ready();
  if (!rig.expected_verdicts.empty()) h.fail("us: " + num(rig.expected_verdicts.size()) + " grants not FLUSHED");
  rig.run_until_quiet(100000);
  if (h.apb_read(kRegCdcStatus, cdc)) h.fail("us: CDC_STATUS read ended with PSLVERR");
  if (cdc & kCdcLineStopped) h.fail("us: CDC_STATUS.line_stopped still set after the restart: " + hex(cdc));
  if (!(cdc & kCdcStopped)) h.fail("us: CDC_STATUS.stopped cleared without a write");
  if (h.apb_write(kRegCdcStatus, kCdcStopped)) h.fail("us: CDC_STATUS write ended with PSLVERR");
  if (h.apb_read(kRegCdcStatus, cdc) || (cdc & (kCdcStopped | kCdcLineStopped))) {
    h.fail("us: CDC_STATUS " + hex(cdc) + " after clearing stopped");
  }
  const uint32_t sync = env->read(kRegSyncStatus);
  if ((sync & 3) == 2) h.fail("us: still in sync after the clock stop");

  rig.end_loss();
  relock_and_send(rig, setup, phase, unsigned(frame.sfc & 0xFF), true);
}

// A line reset alone in mid-traffic, then a grant, a payload beat and an APB
// access in the first cycle after it; traffic on a new line afterwards.
HBL_TEST(us_line_reset) {
  Rig rig(h);
  h.set_watchdog(~uint64_t(0) / 2);
  const unsigned phase = unsigned(h.random_below(4));
  Setup setup;
  rig.make_env(phase);
  UsEnv* env = rig.env.get();
  env->set_duty(Duty::kFull);
  bring_up(*env, setup, phase, h.random());
  const UsBuild& build = env->build();
  env->run_to_frame(env->newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env->newest_frame();
  const unsigned long_words = build.xgspon ? 3000 : 1200;
  queue_traffic(rig, frame, long_words, 8);
  while (env->unsent() > 0) h.run_line_cycles(8);
  const int64_t u0 = env->burst_start(frame, 40);
  env->run_to_edge(uint64_t(env->timing().first_edge_at(u0 + int64_t(long_words) * 16)));

  // every output held during the reset, and nothing answered or taken after it
  rig.take_over();
  rig.expected_verdicts.clear();
  bool in_reset = false;
  bool released = false;
  bool line_active_seen = false;
  uint64_t reset_edges = 0;
  uint64_t responses_after = 0;
  auto check_edge = [&](const LineOutputs& out) {
    if (in_reset) {
      ++reset_edges;
      if (out.line_active || out.tx_en || out.tx_data || out.s_axis_tready || out.grant_req_ready ||
          out.grant_rsp_valid) {
        h.fail("us: at edge " + num(out.cycle) + " in the line reset: line_active " + num(out.line_active) +
               " tx_en " + hex(out.tx_en) + " s_axis_tready " + num(out.s_axis_tready) + " grant_req_ready " +
               num(out.grant_req_ready) + " grant_rsp_valid " + num(out.grant_rsp_valid));
      }
    }
    if (released) {
      if (out.line_active) line_active_seen = true;
      if (out.grant_rsp_valid) ++responses_after;
      if (out.grant_req_ready) h.fail("us: grant_req_ready high after the line reset with US_CTRL.enable 0");
      if (out.s_axis_tready) h.fail("us: s_axis_tready high after the line reset");
      if (out.tx_en || out.tx_data) h.fail("us: tx_en or tx_data high after the line reset");
    }
  };
  rig.on_edge = check_edge;
  in_reset = true;
  h.set_line_reset(true);
  h.run_line_cycles(30);

  // from the first cycle after the release: a grant and a payload beat are
  // driven, and an APB read starts
  const UsGrant grant = env->make_grant(frame, 100, 4, 0, false);
  rig.on_edge = nullptr;
  rig.own = false;
  rig.env.reset();
  const unsigned lanes = 2 * unsigned(h.width()) / kUsWordBits;
  h.us_source = [&](uint64_t cycle, LineInputs& in) {
    in.tx_strobe = !h.xgspon() && (cycle & 3) == phase;
    in.grant_req = grant.pack();
    in.grant_req_valid = released;
    for (unsigned j = 0; j < lanes; ++j) in.s_axis_tdata[j] = 0x5A5A0000u + j;
    in.s_axis_tkeep = (1u << lanes) - 1;
    in.s_axis_tlast = true;
    in.s_axis_tvalid = released;
  };
  h.on_line_outputs = check_edge;
  h.rx_source = nullptr;
  h.set_line_reset(false);
  in_reset = false;
  released = true;
  const uint64_t release_edge = h.line_cycle();
  h.apb_start(false, kRegSyncStatus, 0);
  for (unsigned i = 0; i < 400 && h.apb_busy(); ++i) h.run_line_cycles(1);
  if (h.apb_busy()) h.fail("us: APB read at the reset release did not complete");
  if (!h.apb_last_error() && h.apb_last_rdata() != 0) {
    h.fail("us: SYNC_STATUS read " + hex(h.apb_last_rdata()) + " right after the line reset");
  }
  h.run_line_cycles(200);
  uint32_t value = 0;
  if (h.apb_read(kRegUsStatus, value) || value != 0) h.fail("us: US_STATUS " + hex(value) + " after the line reset");
  if (!line_active_seen) h.fail("us: line_active did not rise after the line reset");
  if (responses_after) h.fail("us: " + num(responses_after) + " responses after the line reset");
  if (reset_edges == 0) h.fail("us: no line edge seen in the reset");
  std::printf("us_line_reset: %llu edges in reset, released at edge %llu\n",
              static_cast<unsigned long long>(reset_edges), static_cast<unsigned long long>(release_edge));
  // the grant and beat were never taken, so a second reset withdraws them
  released = false;
  h.set_line_reset(true);
  h.us_source = [&](uint64_t cycle, LineInputs& in) {
    in.tx_strobe = !h.xgspon() && (cycle & 3) == phase;
    in.grant_req_valid = false;
    in.s_axis_tvalid = false;
  };
  h.run_line_cycles(20);
  h.set_line_reset(false);
  h.run_line_cycles(16);

  // the registers are back at reset, so the new environment starts from them
  rig.on_edge = nullptr;
  rig.grants.clear();
  Rig fresh(h);
  fresh.make_env(phase);
  UsEnv& next = *fresh.env;
  next.set_expect_no_underrun(true);
  next.set_duty(Duty::kFull);
  bring_up(next, setup, phase, disjoint_sfc(h, frame.sfc));
  next.run_to_frame(next.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival after = *next.newest_frame();
  fresh.submit(next.make_grant(after, 200, 300, 0, true));
  fresh.submit(next.make_grant(after, 900, 7, 1 % next.build().profiles, false));
  wait_verdicts(next);
  Least least;
  least.all_exact = false;
  least.exact = 2;
  finish_bursts(next, "bursts after the line reset", least, false);
}

// An APB reset in mid-traffic: the line domain goes on and every burst stays
// bit exact.
HBL_TEST(us_apb_reset) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kRandom);
  Setup setup;
  const unsigned phase = unsigned(h.random_below(4));
  bring_up(env, setup, phase, h.random());
  const UsBuild& build = env.build();
  for (unsigned round = 0; round < 3; ++round) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 50;
    for (unsigned i = 0; i < 12 && start < build.frame_words() - 100; ++i) {
      const UsGrant grant = env.make_grant(frame, start, 1 + unsigned(h.random_below(build.xgspon ? 900 : 200)),
                                           unsigned(h.random_below(build.profiles)), h.random_below(2) != 0);
      env.submit(grant);
      start += spacing_words(env, grant) + unsigned(h.random_below(200));
    }
    h.run_line_cycles(env.frame_edges() / 8 + h.random_below(env.frame_edges() / 4));
    h.set_apb_reset(true);
    h.run_pclk_cycles(5 + h.random_below(20));
    h.set_apb_reset(false);
    h.run_pclk_cycles(16);
    const uint32_t status = env.read(kRegUsStatus);
    if (status != env.queued() && status + 1 != env.queued() && status != env.queued() + 1) {
      h.fail("us: US_STATUS.queued " + num(status) + " after the APB reset, about " + num(env.queued()));
    }
  }
  Least least;
  least.issued = 20;
  finish_bursts(env, "us_apb_reset", least);
}

// A rejected grant of 15,000 words between two valid bursts 1 us apart: the
// second burst is sent bit exactly, whatever the rejection.
HBL_TEST(us_rejected_between) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kFull);
  Setup setup;
  setup.max_repeats = 2;
  bring_up(env, setup, unsigned(h.random_below(4)), h.random());
  const UsBuild& build = env.build();
  // 1 us of upstream bits, in words
  const unsigned apart = build.xgspon ? 311 : 78;
  const unsigned big = 15000;
  const UsStatus kinds[] = {UsStatus::kOverlap, UsStatus::kBadProfile, UsStatus::kBadFrame, UsStatus::kLate,
                            UsStatus::kOverlap};
  for (UsStatus kind : kinds) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    const FrameArrival old = frame_with_index(env, frame.index - 3);
    unsigned start = 100 + unsigned(h.random_below(200));
    const unsigned first_length = std::max(1u, apart / 2 - unsigned(h.random_below(apart / 4)));
    UsGrant first = env.make_grant(frame, start, first_length, 0, false);
    env.submit(first);
    // checked one edge after the first verdict, so W upstream bits at least
    // behind it to pass the LATE check
    const unsigned spacing = kMinSpacingWords * build.width / kUsWordBits;
    UsGrant rejected = env.make_grant(frame, start + spacing - 1, big, 0, true);
    if (kind == UsStatus::kBadProfile) {
      rejected.start = start + apart / 2;
      rejected.profile = env.config().profile_count;
    } else if (kind == UsStatus::kBadFrame) {
      rejected.start = start + apart / 2;
      rejected.sfc_low ^= 0x80;
    } else if (kind == UsStatus::kLate) {
      rejected.start = start + apart / 2;
      rejected.sfc_low = unsigned(old.sfc & 0xFF);
    }
    if (!build.xgspon && kind != UsStatus::kBadFrame) rejected.length = std::min(big, build.frame_words());
    env.submit(rejected);
    env.submit(env.make_grant(frame, start + apart, 1 + unsigned(h.random_below(60)), 0, h.random_below(2) != 0));
    wait_verdicts(env);
    const auto& log = env.verdict_log();
    if (log.size() < 3 || log[log.size() - 3].status != UsStatus::kIssued ||
        log[log.size() - 2].status != kind || log.back().status != UsStatus::kIssued) {
      h.fail(std::string("us: verdicts around a rejected ") + us_status_name(kind) + " grant not as aimed");
    }
  }
  Least least;
  least.checked = 10;
  finish_bursts(env, "us_rejected_between", least);
}

// An underrun from a stalled source, a long packet and a burst abandoned by
// US_CTRL.enable written 0, each followed by a burst that must be bit exact.
HBL_TEST(us_payload_errors) {
  Rig rig(h);
  h.set_watchdog(~uint64_t(0) / 2);
  const unsigned phase = unsigned(h.random_below(4));
  Setup setup;
  rig.make_env(phase);
  UsEnv* env = rig.env.get();
  env->set_duty(Duty::kFull);
  bring_up(*env, setup, phase, h.random());
  const UsBuild& build = env->build();

  unsigned case_index = 0;
  env->set_packet_chooser([&](const UsGrant& grant) {
    PacketPlan plan;
    plan.words = grant.length;
    if (grant.length >= 100 && case_index == 0) {
      plan.kind = PacketKind::kStalled;
      plan.stall_at = grant.length / 3;
      plan.stall_cycles = 3000;
    } else if (grant.length >= 100 && case_index == 1) {
      plan.kind = PacketKind::kLong;
      plan.words = grant.length + 37;
    }
    return plan;
  });
  for (case_index = 0; case_index < 2; ++case_index) {
    env->run_to_frame(env->newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env->newest_frame();
    const UsGrant faulty = env->make_grant(frame, 100, 400, 0, true);
    rig.submit(faulty);
    // the next packet waits behind the stall, so its burst starts after it
    const unsigned stall_words = unsigned(3000 * build.width / (build.ratio() * kUsWordBits)) + 64;
    rig.submit(
        env->make_grant(frame, 100 + spacing_words(*env, faulty) + stall_words, 60, 1 % build.profiles, true));
    wait_verdicts(*env);
    env->drain(env->frame_edges());
  }
  const auto& outcomes = env->outcome_log();
  if (outcomes.size() < 4 || outcomes[0].status != UsStatus::kUnderrun || outcomes[1].status != UsStatus::kSent ||
      outcomes[2].status != UsStatus::kSent || !outcomes[2].length_mismatch || outcomes[3].status != UsStatus::kSent) {
    std::string seen;
    for (const auto& outcome : outcomes) {
      seen += " " + num(outcome.tag) + ":" + us_status_name(outcome.status) + (outcome.length_mismatch ? "*" : "");
    }
    h.fail("us: outcomes of the underrun and long packet cases not as aimed:" + seen);
  }
  if (env->stats().bursts_exact != env->stats().bursts_checked) h.fail("us: a burst was not bit exact");

  // abandoned: enable written 0 in the middle of a burst
  case_index = 2;
  env->run_to_frame(env->newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env->newest_frame();
  const unsigned long_words = build.xgspon ? 2000 : 800;
  queue_traffic(rig, frame, long_words, 4);
  while (env->unsent() > 0) h.run_line_cycles(8);
  const int64_t u0 = env->burst_start(frame, 40);
  env->run_to_edge(uint64_t(env->timing().first_edge_at(u0 + int64_t(long_words) * 8)));
  rig.take_over();
  const uint64_t write_start = h.line_cycle();
  rig.start_loss(write_start, UINT64_MAX, false);
  if (h.apb_write(kRegUsCtrl, 0)) h.fail("us: US_CTRL write ended with PSLVERR");
  const uint64_t write_done = h.line_cycle();
  rig.set_loss_last(write_done);
  h.run_line_cycles(kFlushEdges + 400);
  rig.check_flush_ready();
  rig.run_until_quiet(100000);
  if (rig.cut_bursts() < 1) h.fail("us: the burst in flight was not cut by the flush");
  bool abandoned = false;
  for (const auto& outcome : rig.own_outcomes) abandoned |= outcome.first == UsStatus::kAbandoned;
  if (!abandoned) h.fail("us: no ABANDONED outcome after US_CTRL.enable written 0");
  std::printf("us_payload_errors: US_CTRL write from edge %llu to %llu\n",
              static_cast<unsigned long long>(write_start), static_cast<unsigned long long>(write_done));
  rig.end_loss();
  relock_and_send(rig, setup, phase, unsigned(frame.sfc & 0xFF), false);
}

// Two bursts in one transmit word, at every position of the boundary in the
// word, as chains of minimum bursts at the 8W spacing with adjacent windows.
HBL_TEST(us_two_per_word) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kFull);
  const unsigned width = unsigned(h.width());
  const unsigned spacing = kMinSpacingWords * width / kUsWordBits;
  // lead + lag fills the 8W spacing of one-word bursts exactly
  const unsigned sum = kMinSpacingWords * width - kPatternBits - kUsWordBits;
  Setup setup;
  setup.lead = sum / 2;
  setup.lag = sum - sum / 2;
  std::vector<UsProfile> profiles = random_profiles(h, env.build().profiles, 0);
  bring_up(env, setup, unsigned(h.random_below(4)), h.random(), &profiles);
  // eight bursts fill the builder; a longer chain waits for a window to end
  // and makes the next grant LATE
  const unsigned chain = unsigned(h.plusarg("chain", kBuilderBursts));
  const unsigned shifts = unsigned(h.plusarg("shifts", kUsWordBits));

  for (unsigned shift = 0; shift < shifts; ++shift) {
    wait_verdicts(env);
    env.set_laser(setup.lead - shift % setup.lead, setup.lag + shift % setup.lead);
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    // an even and an odd start word, so at W = 64 both halves of the word
    for (unsigned part = 0; part < 2; ++part) {
      unsigned start = 64 + part * (chain * spacing + 40 * spacing + 1);
      for (unsigned i = 0; i < chain; ++i, start += spacing) {
        env.submit(env.make_grant(frame, start, 1, 0, false));
      }
    }
  }
  // short bursts on top of the minimum, with the last data bit and the first
  // data bit of the next burst in one word
  wait_verdicts(env);
  env.set_laser(0, 0);
  for (unsigned round = 0; round < 4; ++round) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 100 + round;
    for (unsigned i = 0; i < chain; ++i) {
      const UsGrant grant = env.make_grant(frame, start, spacing, 0, false);
      env.submit(grant);
      start += unsigned(kPatternBits / kUsWordBits) + spacing + (i % 3 == 2 ? 1 : 0);
    }
  }
  finish_bursts(env, "us_two_per_word", Least());
  unsigned overlaps = 0;
  for (const auto& record : env.verdict_log()) overlaps += record.status != UsStatus::kIssued;
  if (overlaps) h.fail("us: " + num(overlaps) + " grants of the chains rejected");
}

// FEC on and off, short final codewords of every length, one full codeword.
HBL_TEST(us_fec) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kFull);
  Setup setup;
  bring_up(env, setup, unsigned(h.random_below(4)), h.random());
  const UsBuild& build = env.build();
  std::vector<unsigned> lengths = {kUsCodewordWords};
  for (unsigned m = 1; m < kUsCodewordWords; ++m) lengths.push_back(m);
  for (unsigned m = 1; m < kUsCodewordWords; ++m) {
    lengths.push_back(kUsCodewordWords * (1 + unsigned(h.random_below(build.xgspon ? 4 : 2))) + m);
  }
  size_t next = 0;
  while (next < lengths.size()) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 50;
    while (next < lengths.size() && start < build.frame_words() - 400) {
      const bool fec = next % 5 != 4 || lengths[next] == kUsCodewordWords;
      const UsGrant grant =
          env.make_grant(frame, start, lengths[next], unsigned(h.random_below(build.profiles)), fec);
      env.submit(grant);
      if (lengths[next] == kUsCodewordWords) {
        env.submit(env.make_grant(frame, start + spacing_words(env, grant), kUsCodewordWords, 0, false));
        start += spacing_words(env, grant);
      }
      // no more than eight bursts start within ISSUE_LEAD, so none waits
      // for the builder and turns the next grant LATE
      const unsigned builder_words = (setup.issue_lead + setup.lead) / (kBuilderBursts * kUsWordBits) + 1;
      start += std::max(spacing_words(env, grant), builder_words) + unsigned(h.random_below(8));
      ++next;
    }
  }
  Least least;
  least.issued = lengths.size();
  finish_bursts(env, "us_fec", least);
}

// A commit with grants checked on the old bank: their bursts keep the old
// bank, later grants take the new one, and PROFILE_BANK.pending holds the
// shadow bank until the old grants are final.
HBL_TEST(us_profile_commit) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  // grants issued long before their bursts, so the old bank stays referred
  // to for a good part of a frame; all eight fit in the builder at once
  constexpr unsigned kOldGrants = 5;
  constexpr unsigned kNewGrants = 3;
  Setup setup;
  setup.eq_delay = uint32_t(2 * kFrameBits);
  setup.issue_lead = 400000;
  const UsBuild& build = env.build();
  std::vector<UsProfile> old_bank = random_profiles(h, build.profiles, 4);
  bring_up(env, setup, unsigned(h.random_below(4)), h.random(), &old_bank);
  std::vector<UsProfile> new_bank = random_profiles(h, build.profiles, 4);
  const std::vector<UsProfile> ignored = random_profiles(h, build.profiles, 4);
  for (unsigned p = 0; p < build.profiles; ++p) new_bank[p].repeats = old_bank[p].repeats + 1;

  auto read_bank_matches = [&](const std::vector<UsProfile>& bank) {
    for (unsigned p = 0; p < build.profiles; ++p) {
      const uint32_t base = HBL_PROFILE_OFFSET(p);
      const uint32_t values[] = {uint32_t(bank[p].preamble >> 32), uint32_t(bank[p].preamble), bank[p].repeats,
                                 uint32_t(bank[p].delimiter >> 32), uint32_t(bank[p].delimiter)};
      for (unsigned r = 0; r < 5; ++r) {
        if (env.read(base + 4 * r) != values[r]) return false;
      }
    }
    return true;
  };

  // old-bank grants checked and issued, then the commit
  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  env.write_shadow_profiles(new_bank);
  const FrameArrival frame = *env.newest_frame();
  unsigned start = 60;
  for (unsigned i = 0; i < kOldGrants; ++i) {
    const UsGrant grant =
        env.make_grant(frame, start, 20 + unsigned(h.random_below(200)), i % build.profiles, i % 2);
    env.submit(grant);
    start += (300 + grant.length * 5 / 4) + 200;
  }
  wait_verdicts(env);
  const unsigned old_bank_index = env.active_bank();
  if (!env.commit_profiles()) h.fail("us: the commit with no grant on the shadow bank did not switch");
  if (!env.profiles_pending()) h.fail("us: stimulus: no old-bank grant outstanding after the commit");

  // while pending: shadow writes and commits are ignored
  env.write_shadow_profiles(ignored);
  if (env.commit_profiles()) h.fail("us: a commit while pending switched the bank");

  // new-bank grants later in the same frame, clear of the time the
  // register accesses took
  start = std::min(start + (build.xgspon ? 3000 : 1000), build.frame_words() - 2400);
  for (unsigned i = 0; i < kNewGrants; ++i) {
    const UsGrant grant =
        env.make_grant(frame, start, 20 + unsigned(h.random_below(100)), i % build.profiles, i % 2);
    env.submit(grant);
    start += (300 + grant.length * 5 / 4) + 200;
  }

  // pending follows the old-bank outcomes; a read is judged when the model's
  // pending is the same before and after it
  uint64_t pending_cleared = 0;
  while (!env.idle() && h.line_cycle() < frame.psync_edge + 6 * env.frame_edges()) {
    const bool before = env.profiles_pending();
    const uint32_t value = env.read(kRegProfileBank);
    const bool after = env.profiles_pending();
    if (!(value & HBL_PROFILE_BANK_PENDING_MASK) && pending_cleared == 0) pending_cleared = h.line_cycle();
    if (before == after && bool(value & HBL_PROFILE_BANK_PENDING_MASK) != before) {
      h.fail("us: PROFILE_BANK.pending " + num(HBL_FIELD_GET(value, HBL_PROFILE_BANK_PENDING)) + " at edge " +
             num(h.line_cycle()) +
             ", expected " + num(before));
    }
    if (HBL_FIELD_GET(value, HBL_PROFILE_BANK_ACTIVE) == old_bank_index) h.fail("us: PROFILE_BANK.active back on the old bank");
    h.run_line_cycles(100);
  }
  finish_bursts(env, "us_profile_commit", Least());
  if (env.stats().issued != kOldGrants + kNewGrants) {
    h.fail("us: " + num(env.stats().issued) + " grants issued, " + num(kOldGrants + kNewGrants) + " submitted");
  }
  if ((env.read(kRegProfileBank) & 2) != 0) h.fail("us: PROFILE_BANK.pending still 1 with every grant final");
  if (!read_bank_matches(old_bank)) h.fail("us: shadow bank changed by writes while pending");
  std::printf("us_profile_commit: pending cleared by edge %llu\n", static_cast<unsigned long long>(pending_cleared));
}

// Payload at exactly the minimum duty over long and back-to-back bursts and a
// train of 13-word packets, with no underrun; then below it, with the
// UNDERRUN outcomes of the in-time rule.
HBL_TEST(us_duty) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  Setup setup;
  setup.max_repeats = 0;
  setup.issue_lead = 4096;
  bring_up(env, setup, unsigned(h.random_below(4)), h.random());
  const UsBuild& build = env.build();
  const unsigned lanes = build.lanes();

  // duty shaper over the env's source: a beat is withheld while the last 15
  // ready cycles already carry the minimum, and once shown it is held. The
  // env keeps its beat pending while it is withheld, so it is put back here.
  bool shaping = true;
  std::array<unsigned, 16> window{};
  window.fill(lanes);
  unsigned at = 0;
  bool shown = false;
  bool held = false;
  LineInputs beat;
  auto env_inputs = h.us_source;
  auto env_outputs = h.on_line_outputs;
  h.us_source = [&](uint64_t cycle, LineInputs& in) {
    env_inputs(cycle, in);
    if (!shaping) return;
    if (held && !in.s_axis_tvalid) {
      in.s_axis_tdata = beat.s_axis_tdata;
      in.s_axis_tkeep = beat.s_axis_tkeep;
      in.s_axis_tlast = beat.s_axis_tlast;
    } else if (in.s_axis_tvalid && !held) {
      beat = in;
      held = true;
    }
    if (!held) return;
    in.s_axis_tvalid = true;
    if (shown) return;
    unsigned recent = 0;
    for (unsigned i = 1; i < window.size(); ++i) recent += window[(at + i) % window.size()];
    if (recent < 8 * lanes || h.random_below(16) == 0) {
      shown = true;
      return;
    }
    in.s_axis_tvalid = false;
  };
  h.on_line_outputs = [&](const LineOutputs& out) {
    if (out.s_axis_tready) {
      window[at] = out.inputs.s_axis_tvalid ? unsigned(__builtin_popcount(out.inputs.s_axis_tkeep)) : 0;
      at = (at + 1) % window.size();
    }
    if (out.inputs.s_axis_tvalid && out.s_axis_tready) {
      shown = false;
      held = false;
    }
    env_outputs(out);
  };

  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  unsigned phase_index = 0;
  env.set_packet_chooser([&](const UsGrant& grant) {
    PacketPlan plan;
    plan.words = grant.length;
    if (phase_index == 2) plan.empty_last_beat = grant.length % lanes == 0;
    return plan;
  });
  for (phase_index = 0; phase_index < 3; ++phase_index) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    unsigned start = 40;
    for (unsigned i = 0; i < 24 && start < build.frame_words() - 400; ++i) {
      unsigned length = 13;
      if (phase_index == 0) length = 200 + unsigned(h.random_below(build.xgspon ? 2000 : 600));
      if (phase_index == 2) length = lanes * (2 + unsigned(h.random_below(8)));
      const UsGrant grant = env.make_grant(frame, start, length, 0, i % 2 == 0);
      env.submit(grant);
      start += spacing_words(env, grant);
    }
    wait_verdicts(env);
  }
  env.drain(env.frame_edges() * 2);
  const uint64_t underruns_at_minimum = env.stats().underrun;
  if (underruns_at_minimum) h.fail("us: " + num(underruns_at_minimum) + " UNDERRUN outcomes at the minimum duty");

  // below the minimum
  shaping = false;
  env.set_expect_no_underrun(false);
  env.set_duty(Duty::kBelow);
  env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival frame = *env.newest_frame();
  unsigned start = 40;
  for (unsigned i = 0; i < 10; ++i) {
    const UsGrant grant = env.make_grant(frame, start, 60 + unsigned(h.random_below(300)), 0, i % 2 == 0);
    env.submit(grant);
    start += spacing_words(env, grant) + 200;
  }
  finish_bursts(env, "us_duty", Least());
  if (env.stats().underrun == 0) h.fail("us: no UNDERRUN outcome below the minimum duty");
}

// Loss of signal, three missing PSyncs and US_CTRL.enable written 0, each in
// the middle of a long burst with grants queued behind it, checked by the
// environment alone: queued grants FLUSHED, the burst cut and ABANDONED, a
// grant of a frame before the loss BAD_FRAME, and a bit-exact burst after.
HBL_TEST(us_flush) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_duty(Duty::kFull);
  env.set_expect_no_underrun(true);
  const unsigned ratio = h.xgspon() ? 1 : 4;
  const unsigned long_words = h.xgspon() ? 3000 : 1200;
  const unsigned first_start = 40;
  // the middle of the long burst falls three frames after its own frame, on
  // the third missing PSync
  Setup setup;
  setup.eq_delay =
      uint32_t(3 * kFrameBits - kResponseReset - ratio * (kUsWordBits * first_start + 16 * long_words));
  bring_up(env, setup, unsigned(h.random_below(4)), h.random());
  const UsBuild& build = env.build();

  const char* const causes[] = {"loss of signal", "missing PSyncs", "US_CTRL.enable written 0"};
  for (unsigned cause = 0; cause < 3; ++cause) {
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    if (cause == 1) env.break_psync(3);
    unsigned start = first_start;
    const UsGrant first = env.make_grant(frame, start, long_words, 0, true);
    env.submit(first);
    start += spacing_words(env, first) + 10;
    for (unsigned i = 0; i < 6; ++i) {
      const UsGrant grant = env.make_grant(frame, start, 1 + unsigned(h.random_below(40)),
                                           unsigned(h.random_below(build.profiles)), h.random_below(2) != 0);
      env.submit(grant);
      start += spacing_words(env, grant) + 50;
    }
    while (env.unsent() > 0) h.run_line_cycles(8);

    const UsStats before = env.stats();
    const uint64_t loss_edge = frame.psync_edge + 3 * env.frame_edges();
    env.run_to_edge(loss_edge);
    if (env.unanswered() < 2) h.fail("us: stimulus: fewer than two grants queued at the " + std::string(causes[cause]));
    if (cause == 0) {
      env.set_signal(false);
      h.run_line_cycles(500);
      env.set_signal(true);
    } else if (cause == 2) {
      env.set_enable(false);
    }
    h.run_line_cycles(kFlushEdges + 400);
    if (cause != 2 && env.in_sync()) h.fail("us: the model did not lose sync on the " + std::string(causes[cause]));
    if (!env.drain(env.frame_edges() * 2)) h.fail("us: grants or bursts left after the " + std::string(causes[cause]));
    const UsStats& after = env.stats();
    std::printf("us_flush: %s at edge %llu, %llu FLUSHED, %llu ABANDONED, %llu cut\n", causes[cause],
                static_cast<unsigned long long>(loss_edge),
                static_cast<unsigned long long>(after.flushed - before.flushed),
                static_cast<unsigned long long>(after.abandoned - before.abandoned),
                static_cast<unsigned long long>(after.bursts_cut - before.bursts_cut));
    if (after.flushed - before.flushed < 2 || after.abandoned == before.abandoned ||
        after.bursts_cut == before.bursts_cut) {
      h.fail("us: the " + std::string(causes[cause]) + " did not flush the queue and cut the burst in flight");
    }

    if (cause == 2) {
      env.set_enable(true);
    } else {
      env.lock();
    }
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival next = *env.newest_frame();
    const unsigned bad_before = unsigned(after.rejected[unsigned(UsStatus::kBadFrame)]);
    env.submit(env.make_grant(frame, 2000, 4, 0, false));
    wait_verdicts(env);
    const UsStatus stale = env.verdict_log().back().status;
    if (cause != 2 && env.stats().rejected[unsigned(UsStatus::kBadFrame)] == bad_before) {
      h.fail(std::string("us: grant of a frame before the loss: ") + us_status_name(stale) + ", expected BAD_FRAME");
    }
    env.submit(env.make_grant(next, 300, 150, 0, true));
    wait_verdicts(env);
    expect_last(h, env, UsStatus::kIssued, std::string("burst after the ") + causes[cause]);
    env.drain(env.frame_edges() * 2);
  }
  Least least;
  least.all_exact = false;
  finish_bursts(env, "us_flush", least);
}

// A backward SFC jump with grants queued (the newest frame with a low byte
// times its grants) and LASER_CTRL.lag written lower between two grants (the
// second is checked against the lag used for the first). With +idle=1, an
// idle period of more than 2^25 upstream bits followed by a grant that is
// issued.
HBL_TEST(us_review_cases) {
  UsEnv env(h);
  h.set_watchdog(~uint64_t(0) / 2);
  env.set_expect_no_underrun(true);
  env.set_duty(Duty::kFull);
  Setup setup;
  setup.lead = 32;
  setup.lag = 608;
  bring_up(env, setup, unsigned(h.random_below(4)), h.random());
  const UsBuild& build = env.build();

  // lag lowered between the first grant's check and its issue; the second,
  // queued behind it, is checked with the new value and its window starts
  // two bits past, one bit past and on the end of the old lag
  for (int delta = -1; delta <= 1; ++delta) {
    env.set_laser(32, 608);
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    const UsGrant first = env.make_grant(frame, 200, 30, 0, false);
    env.submit(first);
    while (env.unsent() > 0) h.run_line_cycles(1);
    h.run_line_cycles(kCheckLatency + 4);
    if (!env.verdict_log().empty() && env.verdict_log().back().grant.tag == first.tag) {
      h.fail("us: stimulus: first grant issued before the lag write");
    }
    env.set_laser(unsigned(32 + delta), 16);
    const uint64_t bits = us_burst_bits(first, env.config().profiles[0]);
    const unsigned words = unsigned((bits + 640) / kUsWordBits);
    env.submit(env.make_grant(frame, 200 + words, 5, 0, false));
    wait_verdicts(env);
    expect_last(h, env, delta >= 1 ? UsStatus::kOverlap : UsStatus::kIssued,
                "lag lowered between grants, second window from u1(p) + lag(p) + " + std::to_string(1 - delta));
  }

  // the frame after the jump repeats the low byte of the frame three back,
  // still in the table; grants queued behind one far ahead are checked after
  // the repeat has arrived
  {
    wait_verdicts(env);
    env.wait_register_window();
    env.set_eq_delay(uint32_t(2 * kFrameBits));
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    const unsigned repeated = unsigned((frame.sfc - 3) & 0xFF);
    env.set_line_sfc(frame.sfc - 3);
    env.submit(env.make_grant(frame, 0, 20, 0, false));
    UsGrant renewed = env.make_grant(frame, 200, 30, 0, true);
    renewed.sfc_low = repeated;
    env.submit(renewed);
    // checked after the third frame of the jump, with the frame before the
    // jump still the newest of its low byte
    env.submit(env.make_grant(frame, 400, 10, 0, false));
    wait_verdicts(env);
    const auto& log = env.verdict_log();
    const FrameArrival& after = frame_with_index(env, frame.index + 1);
    if ((after.sfc & 0xFF) != repeated) h.fail("us: stimulus: the SFC did not jump back");
    if (log.size() < 3) {
      h.fail("us: verdicts missing after the SFC jump");
    } else {
      std::printf("us_review_cases: SFC jump from 0x%02x to 0x%02x, verdicts %s %s %s\n",
                  unsigned(frame.sfc & 0xFF), repeated, us_status_name(log[log.size() - 3].status),
                  us_status_name(log[log.size() - 2].status), us_status_name(log.back().status));
      const auto& renewed_verdict = log[log.size() - 2];
      if (renewed_verdict.grant.tag != renewed.tag || renewed_verdict.status != UsStatus::kIssued) {
        h.fail("us: grant for the SFC low byte repeated by a backward jump not ISSUED from the newest frame");
      }
      if (renewed_verdict.edge < after.psync_edge + kTableSettle) {
        h.fail("us: stimulus: the grant was checked before the repeated frame arrived");
      }
      if (log.back().status != UsStatus::kLate) h.fail("us: grant of the frame before the jump not LATE");
    }
    env.wait_register_window();
    env.set_eq_delay(setup.eq_delay);
  }

  if (h.plusarg("idle", 0) != 0) {
    env.drain(env.frame_edges() * 4);
    const uint64_t idle_edges = ((uint64_t(1) << 25) + 4096) * build.ratio() / build.width + 1;
    h.run_line_cycles(idle_edges);
    env.run_to_frame(env.newest_frame()->index + 1, kTableSettle + 40);
    const FrameArrival frame = *env.newest_frame();
    env.submit(env.make_grant(frame, 300, 40, 0, true));
    wait_verdicts(env);
    expect_last(h, env, UsStatus::kIssued, "grant after an idle period of 2^25 upstream bits");
  }
  finish_bursts(env, "us_review_cases", Least());
}

// Signal lost +k edges after a frame's PSync, while its PSBd is still being
// decoded. The frame was received before the loss, so its grant is BAD_FRAME
// and no tx_en follows while the line stays in hunt.
HBL_TEST(us_loss_in_decode) {
  Rig rig(h);
  h.set_watchdog(~uint64_t(0) / 2);
  const unsigned phase = unsigned(h.random_below(4));
  const unsigned k = unsigned(h.plusarg("k", 4));
  Setup setup;
  rig.make_env(phase);
  UsEnv* env = rig.env.get();
  env->set_duty(Duty::kFull);
  env->set_expect_no_underrun(true);
  bring_up(*env, setup, phase, h.random());

  env->run_to_frame(env->newest_frame()->index + 1, kTableSettle + 40);
  const FrameArrival previous = *env->newest_frame();
  const uint64_t loss_edge = previous.psync_edge + env->frame_edges() + k;
  env->run_to_edge(loss_edge);
  rig.sd_low = true;
  rig.take_over();
  rig.start_loss(loss_edge, loss_edge, false);
  h.run_line_cycles(kFlushEdges + 400);
  rig.run_until_quiet(100000);
  rig.end_loss();

  FrameArrival lost = previous;
  lost.index += 1;
  lost.sfc += 1;
  lost.psync_edge += env->frame_edges();
  for (const auto& frame : env->frames()) {
    if (frame.index == previous.index + 1) lost = frame;
  }
  const UsStatus status = own_single(rig, env->make_grant(lost, 6000, 4, 0, false));

  uint64_t enabled_edges = 0;
  rig.on_edge = [&](const LineOutputs& out) { enabled_edges += out.tx_en != 0; };
  h.run_line_cycles(200000);
  rig.on_edge = nullptr;
  std::printf("us_loss_in_decode: loss %u edges after the PSync, verdict %s, tx_en high at %llu edges\n", k,
              us_status_name(status), static_cast<unsigned long long>(enabled_edges));
  if (status != UsStatus::kBadFrame) {
    h.fail(std::string("us: grant of the frame decoded after the loss: ") + us_status_name(status) +
           ", expected BAD_FRAME");
  }
  if (enabled_edges != 0) h.fail("us: tx_en high in hunt after the loss");
}
