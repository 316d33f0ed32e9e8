#include "tod_model.h"

#include <algorithm>
#include <cstdio>
#include <tuple>

namespace tod_model {

namespace {

constexpr size_t kMaxAccounts = 4096;

auto time_key(const Time& t) { return std::make_tuple(t.sec, t.ns, t.frac); }

auto capture_key(const Capture& c) {
  return std::make_tuple(c.armed, c.done, c.missed, c.target, time_key(c.captured), c.raised);
}

auto pending_key(const PendingFrame& p) {
  return p.valid ? std::make_tuple(true, p.edge, p.sfc, time_key(p.time))
                 : std::make_tuple(false, uint64_t(0), uint64_t(0), time_key(Time()));
}

auto account_key(const Account& a) {
  return std::make_tuple(a.known, a.running, a.applied, time_key(a.time), a.incr, a.pps,
                         capture_key(a.capture), pending_key(a.pending));
}

}  // namespace

bool operator==(const Time& a, const Time& b) { return time_key(a) == time_key(b); }
bool operator!=(const Time& a, const Time& b) { return !(a == b); }
bool operator<(const Time& a, const Time& b) { return time_key(a) < time_key(b); }

std::string to_string(const Time& t) {
  char text[80];
  std::snprintf(text, sizeof text, "%llu s %09u ns frac 0x%011llx",
                static_cast<unsigned long long>(t.sec), t.ns,
                static_cast<unsigned long long>(t.frac));
  return text;
}

bool Account::operator<(const Account& other) const {
  return account_key(*this) < account_key(other);
}

bool Account::operator==(const Account& other) const {
  return account_key(*this) == account_key(other);
}

uint64_t nominal_increment(int width) {
  return width == 32 ? 0x3370B96A673Eull : 0x66E172D4CE7Cull;
}

Time add_units(const Time& t, uint64_t units) {
  Time out = t;
  const uint64_t total = t.frac + (units & kFracMask);
  out.frac = total & kFracMask;
  uint64_t ns = uint64_t(t.ns) + (units >> kFracBits) + (total >> kFracBits);
  out.sec = (t.sec + ns / kNsPerSecond) & kSecMask;
  out.ns = uint32_t(ns % kNsPerSecond);
  return out;
}

Time add_ns(const Time& t, int64_t ns) {
  Time out = t;
  int64_t total = int64_t(t.ns) + ns;
  int64_t carry = 0;
  while (total >= int64_t(kNsPerSecond)) {
    total -= kNsPerSecond;
    carry++;
  }
  while (total < 0) {
    total += kNsPerSecond;
    carry--;
  }
  out.ns = uint32_t(total);
  out.sec = uint64_t(int64_t(t.sec) + carry) & kSecMask;
  return out;
}

Time capture_time(const Time& at_edge, uint64_t incr, unsigned offset, int width) {
  return add_units(at_edge, (uint64_t(offset) * incr) / uint64_t(width));
}

bool sfc_past(uint64_t sfc, uint64_t target) {
  const uint64_t distance = (sfc - target) & kSfcMask;
  return distance >= 1 && distance <= (uint64_t(1) << 50);
}

uint32_t stored_set_ns(uint32_t written) {
  const uint32_t ns = written & 0x3FFFFFFF;
  return ns > kSetNsLimit ? kSetNsLimit : ns;
}

int32_t stored_step(uint32_t written) {
  const int64_t value = int32_t(written);
  if (value > kStepLimit) return kStepLimit;
  if (value < -kStepLimit) return -kStepLimit;
  return int32_t(value);
}

TodModel::TodModel(int width) : width_(width) {
  Account account;
  account.incr = nominal_increment(width);
  accounts_.push_back(account);
}

void TodModel::forget_time() {
  for (Account& account : accounts_) {
    account.known = false;
    account.running = true;
  }
  merge();
}

void TodModel::begin_command(uint32_t commands, const Staged& staged, uint64_t first_edge) {
  open_ = true;
  commands_ = commands;
  staged_ = staged;
  first_edge_ = first_edge;
  for (Account& account : accounts_) account.applied = false;
}

bool TodModel::finish_command(bool applied) {
  open_ = false;
  std::vector<Account> kept;
  for (const Account& account : accounts_)
    if (account.applied == applied) kept.push_back(account);
  const bool ok = !kept.empty();
  if (ok) accounts_.swap(kept);
  for (Account& account : accounts_) account.applied = false;
  merge();
  return ok;
}

void TodModel::finish_command_either() {
  open_ = false;
  for (Account& account : accounts_) account.applied = false;
  merge();
}

void TodModel::line_reset() {
  open_ = false;
  starting_ = false;
  frames_.clear();
  losses_.clear();
  Account account;
  account.known = true;
  account.running = false;
  account.incr = nominal_increment(width_);
  accounts_.assign(1, account);
}

void TodModel::line_release(uint64_t first_edge, uint64_t latency) {
  starting_ = true;
  start_first_ = first_edge;
  start_last_ = first_edge + latency;
}

void TodModel::frame(uint64_t edge, uint64_t sfc, unsigned offset) {
  frames_[edge] = {sfc & kSfcMask, offset};
}

void TodModel::sync_lost(uint64_t edge) { losses_[edge] = true; }

namespace {

void compare(Capture& capture, PendingFrame& pending) {
  if (capture.armed) {
    if (pending.sfc == capture.target) {
      capture.captured = pending.time;
      capture.done = true;
      capture.armed = false;
      capture.raised = true;
    } else if (sfc_past(pending.sfc, capture.target)) {
      capture.missed = true;
      capture.armed = false;
      capture.raised = true;
    }
  }
  pending.valid = false;
}

}  // namespace

void TodModel::advance(const Account& account, uint64_t index, bool apply, std::vector<Account>& out) const {
  // at most two from the arm, each split once more below
  std::vector<Account>& branches = branches_;
  branches.assign(1, account);
  if (apply) {
    Account& base = branches.front();
    base.applied = true;
    if (commands_ & kRate) base.incr = staged_.incr & kIncrMask;
    if (commands_ & kArm) {
      // a pending SFC may have been compared before the arm took effect
      if (base.pending.valid) {
        Account decoded = base;
        compare(decoded.capture, decoded.pending);
        branches.push_back(decoded);
      }
      // arm and disarm together clear the status and leave it disarmed
      for (Account& branch : branches) {
        branch.capture.armed = !(commands_ & kDisarm);
        branch.capture.done = false;
        branch.capture.missed = false;
        branch.capture.target = staged_.capture_sfc & kSfcMask;
      }
    } else if (commands_ & kDisarm) {
      base.capture.armed = false;
    }
  }

  const auto frame = frames_.find(index);
  const bool loss = losses_.count(index) != 0;
  if (frame != frames_.end()) {
    for (Account& branch : branches) {
      if (branch.pending.valid) compare(branch.capture, branch.pending);
      branch.pending.valid = true;
      branch.pending.edge = index;
      branch.pending.sfc = frame->second.first;
      branch.pending.time = capture_time(branch.time, branch.incr, frame->second.second, width_);
    }
  }

  // An armed capture compares a pending SFC at this edge or waits for a
  // later one. A loss of sync at the last edge of the window may still come
  // first, and one at the PSync edge itself never does.
  for (size_t i = 0, count = branches.size(); i < count; i++) {
    const PendingFrame pending = branches[i].pending;
    if (!pending.valid || !branches[i].capture.armed) continue;
    const bool last = index + 1 >= pending.edge + kDecodeEdges;
    const bool forced = (last && !loss) || (loss && index == pending.edge);
    Account compared = branches[i];
    compare(compared.capture, compared.pending);
    if (forced) branches[i] = compared;
    else branches.push_back(compared);
  }

  for (Account& branch : branches) {
    Capture& capture = branch.capture;
    if (branch.pending.valid && index + 1 >= branch.pending.edge + kDecodeEdges) branch.pending.valid = false;
    if (loss) {
      if (capture.armed) {
        capture.missed = true;
        capture.armed = false;
        capture.raised = true;
      }
      branch.pending.valid = false;
    }

    const Time before = branch.time;
    if (apply && (commands_ & kSet)) {
      branch.time.sec = staged_.set_sec & kSecMask;
      branch.time.ns = staged_.set_ns;
      branch.time.frac = 0;
      branch.known = true;
      branch.pps = false;
    } else if (!branch.running) {
      branch.pps = false;
    } else {
      branch.time = add_units(branch.time, branch.incr);
      if (apply && (commands_ & kStep)) branch.time = add_ns(branch.time, staged_.step);
      branch.pps = branch.time.sec == ((before.sec + 1) & kSecMask);
    }
    out.push_back(branch);
  }
}

bool TodModel::edge(uint64_t index, bool pps, uint64_t sec, uint32_t ns) {
  edges_seen_++;
  pps_seen_ += pps;

  // compare
  std::vector<Account>& matching = matching_;
  matching.clear();
  for (const Account& account : accounts_) {
    if (!account.known || (account.time.sec == sec && account.time.ns == ns && account.pps == pps))
      matching.push_back(account);
  }
  const bool ok = !matching.empty();
  if (ok) {
    accounts_.swap(matching);
  } else {
    last_mismatch_ = describe();
    for (Account& account : accounts_) {
      account.time.sec = sec;
      account.time.ns = ns;
      account.pps = pps;
    }
  }

  // move on, one branch for each admissible start and apply edge
  std::vector<Account>& next = next_;
  next.clear();
  next.reserve(accounts_.size() * 2);
  for (const Account& account : accounts_) {
    Account starts[2] = {account, account};
    unsigned start_count = 1;
    if (!account.running && starting_ && index >= start_first_) {
      starts[0].running = true;
      if (index < start_last_) start_count = 2;
    }
    for (unsigned s = 0; s < start_count; s++) {
      const Account& base = starts[s];
      const bool can_apply = open_ && index >= first_edge_ && !base.applied;
      if (can_apply) advance(base, index, true, next);
      advance(base, index, false, next);
    }
  }
  accounts_.swap(next);
  frames_.erase(index);
  losses_.erase(index);
  if (starting_ && index >= start_last_) starting_ = false;
  merge();
  return ok;
}

size_t TodModel::filter(const std::function<bool(const Account&)>& keep) {
  std::vector<Account> kept;
  for (const Account& account : accounts_)
    if (keep(account)) kept.push_back(account);
  if (!kept.empty()) accounts_.swap(kept);
  return kept.empty() ? 0 : accounts_.size();
}

void TodModel::clear_raised() {
  for (Account& account : accounts_) account.capture.raised = false;
  merge();
}

void TodModel::merge() {
  std::sort(accounts_.begin(), accounts_.end());
  accounts_.erase(std::unique(accounts_.begin(), accounts_.end()), accounts_.end());
  if (accounts_.size() > kMaxAccounts) accounts_.resize(kMaxAccounts);
}

std::string TodModel::describe() const {
  std::string text = std::to_string(accounts_.size()) + " account(s)";
  const size_t shown = std::min<size_t>(accounts_.size(), 3);
  for (size_t i = 0; i < shown; i++) {
    const Account& a = accounts_[i];
    char line[200];
    std::snprintf(line, sizeof line,
                  "; %s%s incr 0x%012llx pps %d capture armed %d done %d missed %d target 0x%llx at %s",
                  a.known ? "" : "unknown ", to_string(a.time).c_str(),
                  static_cast<unsigned long long>(a.incr), a.pps, a.capture.armed,
                  a.capture.done, a.capture.missed,
                  static_cast<unsigned long long>(a.capture.target),
                  to_string(a.capture.captured).c_str());
    text += line;
    if (a.pending.valid) {
      std::snprintf(line, sizeof line, ", SFC 0x%llx of edge %llu not compared yet",
                    static_cast<unsigned long long>(a.pending.sfc),
                    static_cast<unsigned long long>(a.pending.edge));
      text += line;
    }
  }
  return text;
}

}  // namespace tod_model
