#ifndef HBL_DV_MODEL_TOD_MODEL_H
#define HBL_DV_MODEL_TOD_MODEL_H

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace tod_model {

constexpr unsigned kFracBits = 44;
constexpr uint64_t kFracMask = (uint64_t(1) << kFracBits) - 1;
constexpr uint64_t kSecMask = (uint64_t(1) << 48) - 1;
constexpr uint64_t kIncrMask = (uint64_t(1) << 48) - 1;
constexpr uint64_t kSfcMask = (uint64_t(1) << 51) - 1;
constexpr uint32_t kNsPerSecond = 1000000000;
constexpr int32_t kStepLimit = 999999000;
constexpr uint32_t kSetNsLimit = 999999999;
// a frame's SFC is compared at one of this many edges from its PSync edge on
constexpr uint64_t kDecodeEdges = 64;

// TOD_CTRL bits
constexpr uint32_t kSet = 1u << 0;
constexpr uint32_t kStep = 1u << 1;
constexpr uint32_t kRate = 1u << 2;
constexpr uint32_t kArm = 1u << 3;
constexpr uint32_t kDisarm = 1u << 4;

// seconds, nanoseconds and a 44-bit fraction of a nanosecond
struct Time {
  uint64_t sec = 0;
  uint32_t ns = 0;
  uint64_t frac = 0;
};
bool operator==(const Time& a, const Time& b);
bool operator!=(const Time& a, const Time& b);
bool operator<(const Time& a, const Time& b);
std::string to_string(const Time& t);

uint64_t nominal_increment(int width);
// adds units of 2^-44 ns, carrying into the nanoseconds and seconds
Time add_units(const Time& t, uint64_t units);
// adds a signed step in ns, with the carry or borrow taken into the seconds
Time add_ns(const Time& t, int64_t ns);
// the time of a PSync's first bit at arrival offset d (0 to 2W - 2) from the
// start of the word of edge e
Time capture_time(const Time& at_edge, uint64_t incr, unsigned offset, int width);
// (sfc - target) mod 2^51 lies in 1 to 2^50
bool sfc_past(uint64_t sfc, uint64_t target);

// values stored by register writes
uint32_t stored_set_ns(uint32_t written);
int32_t stored_step(uint32_t written);

// staged registers in force when a command is applied
struct Staged {
  uint64_t incr = 0;
  uint64_t set_sec = 0;
  uint32_t set_ns = 0;
  int32_t step = 0;
  uint64_t capture_sfc = 0;
};

struct Capture {
  bool armed = false;
  bool done = false;
  bool missed = false;
  uint64_t target = 0;
  Time captured;
  bool raised = false;  // TOD_CAPTURE since software last cleared it
};

// a frame received in sync whose SFC has not been compared yet
struct PendingFrame {
  bool valid = false;
  uint64_t edge = 0;  // P, the edge that sampled its PSync's first bit
  uint64_t sfc = 0;
  Time time;  // t(P) + floor(d x increment / W)
};

// One account of the unit that is consistent with every edge seen so far.
struct Account {
  bool known = false;    // false until a set or a line reset fixes the time
  bool running = true;   // false from a line reset to the edge it starts at
  bool applied = false;  // the open command has been applied
  Time time;             // t(e) at the next edge
  uint64_t incr = 0;
  bool pps = false;  // pps expected at the next edge
  Capture capture;
  PendingFrame pending;

  bool operator<(const Account& other) const;
  bool operator==(const Account& other) const;
};

// Time-of-day unit as the ports and registers show it. Edges are fed in
// order, each with the pps, tod_sec and tod_ns sampled at it. A command or
// the start after a line reset takes effect at one edge of a window that is
// only known to lie between two edges, so every admissible edge is kept as a
// separate account. The SFC of a frame is compared at an edge that is only
// known to lie in the first kDecodeEdges edges from its PSync edge, so where
// that order matters against an arm or a loss of sync, both orders are kept
// as accounts too. Accounts that disagree with an observed edge, or later
// with a register read, are dropped.
class TodModel {
 public:
  explicit TodModel(int width);

  int width() const { return width_; }

  // the time is unknown until the first set is applied
  void forget_time();

  // A command whose APB access starts before edge `first_edge` is
  // evaluated. finish_command() is called once the access has completed,
  // before the next edge; applied tells whether it completed without
  // PSLVERR. It returns false when no account applied it as it should.
  void begin_command(uint32_t commands, const Staged& staged, uint64_t first_edge);
  bool finish_command(bool applied);
  // an access abandoned by an APB reset: applied at most once, possibly
  // after the reset, so this is called only once a later access completed
  void finish_command_either();
  bool command_open() const { return open_; }

  // Line reset asserted: time 0, nominal increment, capture cleared, stopped.
  void line_reset();
  // Release seen before `first_edge`; the time starts at one edge in
  // [first_edge, first_edge + latency].
  void line_release(uint64_t first_edge, uint64_t latency);

  // a frame received in sync with a valid SFC, its PSync's first bit sampled
  // at `edge`, with the arrival offset d (the slips since the line reset
  // modulo W plus the bit of the slipped word); given before that edge
  void frame(uint64_t edge, uint64_t sfc, unsigned offset);
  // loss of sync at `edge`
  void sync_lost(uint64_t edge);

  // One edge: checks the observed values against every account and moves
  // the survivors on. Returns false when no account agrees; the accounts are
  // then kept as they were, moved to the observed seconds and nanoseconds,
  // so later edges are still compared.
  bool edge(uint64_t index, bool pps, uint64_t sec, uint32_t ns);

  // Keeps the accounts that satisfy `keep`; returns how many did. None is a
  // failure, and the accounts are then left unchanged.
  size_t filter(const std::function<bool(const Account&)>& keep);
  // software cleared TOD_CAPTURE in IRQ_STATUS
  void clear_raised();

  const std::vector<Account>& accounts() const { return accounts_; }
  std::string describe() const;
  // what the accounts expected at the last edge that none agreed with
  const std::string& last_mismatch() const { return last_mismatch_; }
  uint64_t pps_seen() const { return pps_seen_; }
  uint64_t edges_seen() const { return edges_seen_; }

 private:
  void advance(const Account& account, uint64_t index, bool apply, std::vector<Account>& out) const;
  void merge();

  int width_;
  std::vector<Account> accounts_;

  bool open_ = false;
  uint32_t commands_ = 0;
  Staged staged_;
  uint64_t first_edge_ = 0;

  bool starting_ = false;
  uint64_t start_first_ = 0;
  uint64_t start_last_ = 0;

  std::map<uint64_t, std::pair<uint64_t, unsigned>> frames_;
  std::map<uint64_t, bool> losses_;
  std::string last_mismatch_;
  uint64_t pps_seen_ = 0;
  uint64_t edges_seen_ = 0;

  // storage reused at every edge, so that an edge allocates nothing
  std::vector<Account> matching_;
  std::vector<Account> next_;
  mutable std::vector<Account> branches_;
};

}  // namespace tod_model

#endif
