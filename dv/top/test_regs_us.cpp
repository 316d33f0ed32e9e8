#include <array>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "regs_model.h"

using namespace regs;

namespace {

// rx_sd high with random words, so no frame is ever found
void drive_quiet_line(Harness& h, RegsModel& model) {
  model.set_signal_present(true);
  h.rx_source = [&h](uint64_t, uint64_t& data, bool& signal) {
    data = h.random();
    signal = true;
  };
  // rx_sd was low through the power-on reset
  h.run_line_cycles(20);
  h.apb_write(kIrqStatus, kEvAll);
  h.run_pclk_cycles(20);
  h.run_line_cycles(200);
}

void line_reset(Harness& h, RegsModel& model) {
  h.set_line_reset(true);
  model.reset_line();
  model.set_line_in_reset(true);
  h.run_line_cycles(1 + h.random_below(50));
  h.set_line_reset(false);
  h.run_pclk_cycles(9);
  model.set_line_in_reset(false);
}

constexpr uint32_t kFieldMasks[kProfileFields] = {0xFFFFFFFF, 0xFFFFFFFF, HBL_PROFILE_REPEATS_MASK, 0xFFFFFFFF,
                                                  0xFFFFFFFF};
using Bank = std::array<std::array<uint32_t, kProfileFields>, kProfiles>;

}  // namespace

HBL_TEST(regs_profiles) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  drive_quiet_line(h, model);
  h.set_watchdog(50'000'000);

  // the test keeps its own copy of both banks, beside the model
  std::array<Bank, 2> banks{};
  unsigned active = 0;
  auto read_value = [&h](uint32_t address, const std::string& where) {
    uint32_t value = 0;
    if (h.apb_read(address, value))
      h.fail(where + ": read " + register_name(address) + " ended with PSLVERR");
    return value;
  };
  auto expect_bank = [&](const std::string& where) {
    const uint32_t bank = read_value(kProfileBank, where);
    if (bank != active)
      h.fail(where + ": PROFILE_BANK reads " + hex(bank) + ", expected active " +
             std::to_string(active) + " and pending 0");
  };
  auto expect_shadow = [&](const std::string& where) {
    const Bank& shadow = banks[active ^ 1];
    for (unsigned profile = 0; profile < kProfiles; profile++)
      for (unsigned field = 0; field < kProfileFields; field++) {
        const uint32_t address = profile_address(profile, field);
        const uint32_t value = check.read(address, where);
        if (value != shadow[profile][field])
          h.fail(where + ": " + register_name(address) + " reads " + hex(value) +
                 ", expected the shadow bank's " + hex(shadow[profile][field]));
      }
  };
  auto commit = [&](const std::string& where) {
    const uint32_t other = static_cast<uint32_t>(h.random()) & ~kBankCommit;
    check.write(kProfileBank, kBankCommit | other, 0xF, where + " commit");
    active ^= 1;
  };

  expect_bank("after reset");
  expect_shadow("after reset");
  commit("after reset");
  expect_bank("first commit");
  expect_shadow("first commit");

  const uint64_t rounds = h.plusarg("rounds", 6);
  for (uint64_t round = 0; round < rounds; round++) {
    const std::string where = "round " + std::to_string(round);

    // fill the shadow bank in random order, some fields twice
    std::vector<uint32_t> order;
    for (unsigned index = 0; index < kProfiles * kProfileFields; index++) order.push_back(index);
    for (size_t i = order.size(); i > 1; i--) std::swap(order[i - 1], order[h.random_below(i)]);
    for (unsigned repeat = 0; repeat < 4; repeat++)
      order.push_back(static_cast<uint32_t>(h.random_below(kProfiles * kProfileFields)));
    for (const uint32_t index : order) {
      const unsigned profile = index / kProfileFields;
      const unsigned field = index % kProfileFields;
      const uint32_t data = static_cast<uint32_t>(h.random());
      check.write(profile_address(profile, field), data, 0xF, where + " fill");
      banks[active ^ 1][profile][field] = data & kFieldMasks[field];
    }
    expect_shadow(where + " filled");

    // a write with a strobe clear changes nothing
    const unsigned profile = static_cast<unsigned>(h.random_below(kProfiles));
    const unsigned field = static_cast<unsigned>(h.random_below(kProfileFields));
    check.write(profile_address(profile, field), static_cast<uint32_t>(h.random()),
                static_cast<uint8_t>(h.random_below(15)), where + " strobe error");

    // gaps in the profile window and profiles past the build's are not
    // registers; with 8 profiles the one past them lies beyond the window
    for (uint32_t gap = kDelimiterLo + 4; gap < kProfileStride; gap += 4)
      check.read(profile_address(profile, 0) + gap, where + " gap");
    const unsigned past = kProfiles < 8 ? static_cast<unsigned>(h.random_below(8 - kProfiles)) : 0;
    const uint32_t beyond = profile_address(kProfiles + past, field);
    check.write(beyond, static_cast<uint32_t>(h.random()), 0xF, where + " beyond profiles");
    check.read(beyond, where + " beyond profiles");
    expect_shadow(where + " after the errors");

    // PROFILE_BANK without commit changes nothing
    check.write(kProfileBank, static_cast<uint32_t>(h.random()) & ~kBankCommit, 0xF,
                where + " no commit");
    expect_bank(where + " no commit");

    // the old active bank comes back as the shadow with what it held
    commit(where);
    expect_bank(where + " committed");
    expect_shadow(where + " committed");
    h.run_line_cycles(h.random_below(500));
  }

  // both banks are 0 after a line reset, and bank 0 is active
  line_reset(h, model);
  banks = {};
  active = 0;
  expect_bank("after line reset");
  expect_shadow("after line reset");
  commit("after line reset");
  expect_bank("after line reset, committed");
  expect_shadow("after line reset, committed");
  check.read_all("at the end");
}

namespace {

constexpr unsigned kFracBits = 44;
constexpr uint64_t kFracMask = (1ull << kFracBits) - 1;
constexpr uint64_t kSecMask = (1ull << 48) - 1;
constexpr int64_t kBillion = 1'000'000'000;

struct TodTime {
  uint64_t sec = 0;
  int64_t ns = 0;
  uint64_t frac = 0;
  bool operator==(const TodTime& other) const {
    return sec == other.sec && ns == other.ns && frac == other.frac;
  }
};

void normalize(TodTime& time) {
  while (time.ns >= kBillion) {
    time.ns -= kBillion;
    time.sec = (time.sec + 1) & kSecMask;
  }
  while (time.ns < 0) {
    time.ns += kBillion;
    time.sec = (time.sec - 1) & kSecMask;
  }
}

void add_increment(TodTime& time, uint64_t incr) {
  const uint64_t sum = time.frac + incr;
  time.ns += static_cast<int64_t>(sum >> kFracBits);
  time.frac = sum & kFracMask;
  normalize(time);
}

struct TodCommand {
  uint32_t bits = 0;
  uint64_t set_sec = 0;
  int64_t set_ns = 0;
  int64_t step = 0;
  uint64_t incr = 0;
};

// One reading of the time of day. A hypothesis that has not seen a set since
// the line reset does not know the fraction and is not compared.
struct Hypothesis {
  bool tracked = false;
  TodTime time;
  uint64_t incr = 0;
  bool applied = false;
  bool operator==(const Hypothesis& other) const {
    return tracked == other.tracked && time == other.time && incr == other.incr &&
           applied == other.applied;
  }
};

// Follows the time of day at every edge, exactly and to the fraction. A
// command is applied at one edge, and the crossing only says that this edge
// lies inside its APB access. Every edge of the access is kept as a
// hypothesis, the ones that the ports contradict are dropped, and at least
// one must survive.
class TodTracker {
 public:
  TodTracker(Harness& h, uint64_t reset_incr) : h_(h), reset_incr_(reset_incr) { reset(); }

  void reset() {
    hypotheses_ = {Hypothesis{false, {}, reset_incr_, false}};
    pending_ = false;
  }

  void begin(const TodCommand& command) {
    command_ = command;
    pending_ = true;
    first_edge_ = h_.line_cycle();
    for (Hypothesis& hypothesis : hypotheses_) hypothesis.applied = false;
  }

  void end(const std::string& where) {
    std::vector<Hypothesis> kept;
    for (const Hypothesis& hypothesis : hypotheses_)
      if (hypothesis.applied) kept.push_back(hypothesis);
    pending_ = false;
    if (kept.empty()) {
      h_.fail(where + ": the time of day shows no edge of the access applying the command");
      reset();
      return;
    }
    hypotheses_ = kept;
  }

  void on_sample(const LineOutputs& out) {
    history_.push_back(out);
    if (history_.size() > 8192) history_.pop_front();
    if (h_.line_reset()) return;

    std::vector<Hypothesis> kept;
    for (const Hypothesis& hypothesis : hypotheses_)
      if (!hypothesis.tracked ||
          (hypothesis.time.sec == out.tod_sec && hypothesis.time.ns == out.tod_ns))
        kept.push_back(hypothesis);
    if (kept.empty()) {
      const Hypothesis& first = hypotheses_.front();
      char text[200];
      std::snprintf(text, sizeof(text),
                    "time of day at edge %llu is %llu s %u ns, expected %llu s %lld ns "
                    "(%zu readings)",
                    static_cast<unsigned long long>(out.cycle),
                    static_cast<unsigned long long>(out.tod_sec), out.tod_ns,
                    static_cast<unsigned long long>(first.time.sec),
                    static_cast<long long>(first.time.ns), hypotheses_.size());
      h_.fail(text);
      reset();
      return;
    }

    std::vector<Hypothesis> next;
    auto add = [&next](const Hypothesis& hypothesis) {
      for (const Hypothesis& other : next)
        if (other == hypothesis) return;
      next.push_back(hypothesis);
    };
    for (const Hypothesis& hypothesis : kept) {
      Hypothesis same = hypothesis;
      if (same.tracked) add_increment(same.time, same.incr);
      add(same);
      if (pending_ && !hypothesis.applied && out.cycle >= first_edge_) add(apply(hypothesis));
    }
    if (next.size() > 256) h_.fatal("time of day readings do not converge");
    hypotheses_ = next;
  }

  // the command applied at an edge gives the time of the next edge
  Hypothesis apply(const Hypothesis& before) const {
    Hypothesis after = before;
    after.applied = true;
    if (command_.bits & kTodRate) after.incr = command_.incr;
    if (command_.bits & kTodSet) {
      after.tracked = true;
      after.time = TodTime{command_.set_sec, command_.set_ns, 0};
    } else if (after.tracked) {
      add_increment(after.time, after.incr);
      if (command_.bits & kTodStepCommand) {
        after.time.ns += command_.step;
        normalize(after.time);
      }
    }
    return after;
  }

  bool tracked() const {
    for (const Hypothesis& hypothesis : hypotheses_)
      if (!hypothesis.tracked) return false;
    return true;
  }
  size_t readings() const { return hypotheses_.size(); }
  const std::deque<LineOutputs>& history() const { return history_; }

 private:
  Harness& h_;
  uint64_t reset_incr_;
  std::vector<Hypothesis> hypotheses_;
  bool pending_ = false;
  TodCommand command_;
  uint64_t first_edge_ = 0;
  std::deque<LineOutputs> history_;
};

}  // namespace

HBL_TEST(regs_tod_commands) {
  RegsModel model(h.width(), h.xgspon());
  RegsChecker check(h, model);
  const uint64_t reset_incr = tod_incr_reset(h.width());
  TodTracker tracker(h, reset_incr);
  h.on_line_outputs = [&tracker](const LineOutputs& out) { tracker.on_sample(out); };
  drive_quiet_line(h, model);
  h.set_watchdog(50'000'000);

  auto staged_command = [&](uint32_t bits) {
    TodCommand command;
    command.bits = bits;
    command.set_sec = (static_cast<uint64_t>(model.stored(kTodSetSecHi)) << 32) |
                      model.stored(kTodSetSecLo);
    command.set_ns = model.stored(kTodSetNs);
    command.step = static_cast<int32_t>(model.stored(kTodStep));
    command.incr = (static_cast<uint64_t>(model.stored(kTodIncrHi)) << 32) |
                   model.stored(kTodIncrLo);
    return command;
  };
  auto command = [&](uint32_t bits, const std::string& where) {
    tracker.begin(staged_command(bits));
    check.write(kTodCtrl, bits, 0xF, where);
    tracker.end(where);
    h.run_line_cycles(50 + h.random_below(200));
    if (!tracker.tracked()) h.fail(where + ": time of day not followed after the command");
  };
  auto stage_time = [&](uint64_t sec, uint32_t ns, const std::string& where) {
    check.write(kTodSetSecLo, static_cast<uint32_t>(sec), 0xF, where);
    check.write(kTodSetSecHi, static_cast<uint32_t>(sec >> 32), 0xF, where);
    check.write(kTodSetNs, ns, 0xF, where);
  };
  auto stage_step = [&](int64_t step, const std::string& where) {
    check.write(kTodStep, static_cast<uint32_t>(step), 0xF, where);
    check.read(kTodStep, where);
  };
  auto stage_incr = [&](uint64_t incr, const std::string& where) {
    check.write(kTodIncrLo, static_cast<uint32_t>(incr), 0xF, where);
    check.write(kTodIncrHi, static_cast<uint32_t>(incr >> 32), 0xF, where);
    check.read(kTodIncrLo, where);
    check.read(kTodIncrHi, where);
  };

  // TOD_SEC_LO captures the time at one edge inside its access, and the
  // next reads of TOD_SEC_HI and TOD_NS return the same edge however late
  // they come. The edge is only known to lie inside the access, so the
  // edges of the access and one either side, for the sampling flop, are
  // admitted.
  auto read_time = [&](const std::string& where) {
    uint32_t low = 0;
    uint32_t high = 0;
    uint32_t ns = 0;
    const uint64_t start = h.line_cycle();
    if (h.apb_read(kTodSecLo, low)) h.fail(where + ": TOD_SEC_LO read ended with PSLVERR");
    const uint64_t end = h.line_cycle();
    h.run_line_cycles(h.random_below(300));
    if (h.apb_read(kTodSecHi, high)) h.fail(where + ": TOD_SEC_HI read ended with PSLVERR");
    if (h.apb_read(kTodNs, ns)) h.fail(where + ": TOD_NS read ended with PSLVERR");
    const uint64_t sec = (static_cast<uint64_t>(high) << 32) | low;
    h.run_line_cycles(4);
    for (const LineOutputs& sample : tracker.history())
      if (sample.cycle + 1 >= start && sample.cycle <= end + 1 && sample.tod_sec == sec &&
          sample.tod_ns == ns)
        return;
    char text[160];
    std::snprintf(text, sizeof(text),
                  ": TOD_SEC and TOD_NS read %llu s %u ns, the time of no edge in line cycles "
                  "%llu to %llu",
                  static_cast<unsigned long long>(sec), ns,
                  static_cast<unsigned long long>(start), static_cast<unsigned long long>(end));
    h.fail(where + text);
  };

  const uint64_t ns_per_edge = (reset_incr >> kFracBits) + 1;
  check.read_all("after reset");
  read_time("after reset");

  // set, and the time runs on from it
  const uint64_t start_sec = h.random() & kSecMask;
  stage_time(start_sec, static_cast<uint32_t>(h.random_below(kBillion)), "set");
  h.run_line_cycles(100);
  command(kTodSet, "set");
  for (int i = 0; i < 4; i++) {
    read_time("after set " + std::to_string(i));
    h.run_line_cycles(h.random_below(2000));
  }

  // staged values do nothing without their command
  stage_step(static_cast<int32_t>(1000 + h.random_below(kTodStepMax)), "staged only");
  stage_incr(reset_incr + reset_incr / 3, "staged only");
  stage_time(h.random() & kSecMask, static_cast<uint32_t>(h.random_below(kBillion)),
             "staged only");
  h.run_line_cycles(500);
  if (!tracker.tracked()) h.fail("staged values changed the time of day");
  stage_incr(reset_incr, "staged only");

  // steps forward and back, within a second and across its boundary
  for (int i = 0; i < 3; i++) {
    const std::string where = "step " + std::to_string(i);
    stage_step(1000 + static_cast<int64_t>(h.random_below(kTodStepMax - 999)), where);
    command(kTodStepCommand, where + " forward");
    read_time(where + " forward");
    stage_step(-1000 - static_cast<int64_t>(h.random_below(kTodStepMax - 999)), where);
    command(kTodStepCommand, where + " back");
    read_time(where + " back");
  }
  stage_time(start_sec, kBillion - 20 * ns_per_edge, "carry");
  command(kTodSet, "carry set");
  stage_step(kTodStepMax, "carry");
  command(kTodStepCommand, "step across the second");
  read_time("step across the second");
  stage_time(start_sec, 5 * ns_per_edge, "borrow");
  command(kTodSet, "borrow set");
  stage_step(-static_cast<int64_t>(1000 + h.random_below(kTodStepMax - 999)), "borrow");
  command(kTodStepCommand, "step back across the second");
  read_time("step back across the second");

  // clamped step and set values act as stored
  stage_step(INT32_MAX, "clamped step");
  command(kTodStepCommand, "clamped step forward");
  stage_step(INT32_MIN, "clamped step");
  command(kTodStepCommand, "clamped step back");
  stage_time(start_sec, 0x3FFFFFFF, "clamped set");
  command(kTodSet, "clamped set");
  read_time("clamped set");

  // the seconds wrap at 2^48
  stage_time(kSecMask, kBillion - 30 * ns_per_edge, "wrap");
  command(kTodSet, "wrap set");
  h.run_line_cycles(100);
  read_time("after the seconds wrap");

  // rate changes, a clear one and one of a single unit
  for (const uint64_t incr : {reset_incr + reset_incr / 2, reset_incr / 2 + h.random_below(1000),
                              reset_incr + 1, reset_incr}) {
    stage_incr(incr, "rate");
    command(kTodRate, "rate");
    h.run_line_cycles(1000);
    read_time("rate");
  }

  // combined commands: set with step is a set, rate goes with either
  stage_step(static_cast<int32_t>(1000 + h.random_below(kTodStepMax)), "combined");
  stage_time(h.random() & kSecMask, static_cast<uint32_t>(h.random_below(kBillion)), "combined");
  command(kTodSet | kTodStepCommand, "set and step");
  read_time("set and step");
  stage_incr(reset_incr * 2, "combined");
  command(kTodRate | kTodStepCommand, "rate and step");
  read_time("rate and step");
  stage_incr(reset_incr, "combined");
  command(kTodRate | kTodSet, "rate and set");
  read_time("rate and set");

  // a line reset returns the time to 0 and the increment to its reset value
  h.set_line_reset(true);
  model.reset_line();
  model.set_line_in_reset(true);
  tracker.reset();
  stage_incr(reset_incr * 3, "in reset");
  h.run_line_cycles(1 + h.random_below(50));
  h.set_line_reset(false);
  const uint64_t release = h.line_cycle();
  h.run_pclk_cycles(9);
  model.set_line_in_reset(false);
  for (const LineOutputs& sample : tracker.history())
    if (sample.cycle >= release && sample.cycle < release + 4 &&
        (sample.tod_sec != 0 || sample.tod_ns > 4 * ns_per_edge))
      h.fail("time of day " + std::to_string(sample.tod_sec) + " s " +
             std::to_string(sample.tod_ns) + " ns " + std::to_string(sample.cycle - release) +
             " edges after the line reset");
  check.read_all("after line reset");
  stage_time(h.random() & kSecMask, static_cast<uint32_t>(h.random_below(kBillion)),
             "after line reset");
  command(kTodSet, "set after line reset");
  h.run_line_cycles(2000);
  read_time("after line reset");
  std::printf("time of day followed to the fraction, %zu reading(s) at the end\n",
              tracker.readings());
}
