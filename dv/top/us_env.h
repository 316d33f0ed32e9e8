#ifndef HBL_DV_TOP_US_ENV_H
#define HBL_DV_TOP_US_ENV_H

#include <array>
#include <climits>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "common.h"
#include "harness.h"
#include "us_model.h"

namespace us {

using namespace hbl_model;

constexpr uint32_t kRegSyncCtrl = HBL_SYNC_CTRL_OFFSET;
constexpr uint32_t kRegSyncStatus = HBL_SYNC_STATUS_OFFSET;
constexpr uint32_t kRegIrqStatus = HBL_IRQ_STATUS_OFFSET;
constexpr uint32_t kRegUsCtrl = HBL_US_CTRL_OFFSET;
constexpr uint32_t kRegEqDelay = HBL_EQ_DELAY_OFFSET;
constexpr uint32_t kRegResponseTime = HBL_RESPONSE_TIME_OFFSET;
constexpr uint32_t kRegLaserCtrl = HBL_LASER_CTRL_OFFSET;
constexpr uint32_t kRegIssueLead = HBL_ISSUE_LEAD_OFFSET;
constexpr uint32_t kRegProfileCount = HBL_PROFILE_COUNT_OFFSET;
constexpr uint32_t kRegUsStatus = HBL_US_STATUS_OFFSET;
constexpr uint32_t kRegProfileBank = HBL_PROFILE_BANK_OFFSET;
constexpr uint32_t kRegProfileBase = HBL_PROFILE_BASE_OFFSET;
constexpr uint32_t kSyncCtrlReset = HBL_SYNC_CTRL_RESET;
constexpr uint32_t kResponseReset = HBL_RESPONSE_TIME_RESET;
constexpr uint32_t kIssueLeadReset = HBL_ISSUE_LEAD_RESET;
constexpr uint32_t kProfileCommit = HBL_PROFILE_BANK_COMMIT_MASK;
constexpr unsigned kConfirmCount = HBL_FIELD_GET(kSyncCtrlReset, HBL_SYNC_CTRL_CONFIRM_COUNT);
constexpr unsigned kLossCount = HBL_FIELD_GET(kSyncCtrlReset, HBL_SYNC_CTRL_LOSS_COUNT);
constexpr uint64_t kFlushEdges = 48;
constexpr uint64_t kNoEdge = UINT64_MAX;

// grants whose frame arrived this close before their check could see the
// table either way, so stimulus keeps clear of it
constexpr uint64_t kTableSettle = 64;

enum class PacketKind { kNormal, kShort, kLong, kStalled };
enum class Duty { kFull, kRandom, kBelow };

// what the source sends for one issued grant
struct PacketPlan {
  PacketKind kind = PacketKind::kNormal;
  unsigned words = 0;         // filled in from the kind unless set
  unsigned stall_at = 0;      // word index of the stall
  unsigned stall_cycles = 0;  // cycles without tvalid there
  bool empty_last_beat = false;
};

struct FrameArrival {
  uint64_t index = 0;  // frame number in the line
  uint64_t sfc = 0;
  uint64_t psync_edge = 0;
  unsigned position = 0;  // bit of the received word holding the PSync first bit
  int64_t arrival = 0;    // T
  bool in_sync = false;
  bool psync_broken = false;
  bool sfc_failed = false;  // SFC failed HEC, so the frame was discarded
  uint64_t epoch = 0;  // sync periods since the line started
};

// sets the errors of frame `index` of a model line; spec.sfc and spec.ponid
// come filled in
using FrameErrorMaker = std::function<void(uint64_t index, FrameSpec& spec)>;

struct UsStats {
  uint64_t accepted = 0;
  uint64_t verdicts = 0;
  uint64_t issued = 0;
  uint64_t rejected[9] = {};
  uint64_t outcomes = 0;
  uint64_t sent = 0, underrun = 0, mismatched = 0;
  uint64_t bursts_checked = 0;
  uint64_t bursts_exact = 0;  // first bit and both tx_en edges exact
  uint64_t words_checked = 0;
  uint64_t ambiguous_checks = 0;
  uint64_t flushed = 0, abandoned = 0, bursts_cut = 0;
  // grants whose start word follows the delimiter
  uint64_t start_ref_accepted = 0;
  uint64_t start_ref_issued = 0;
  uint64_t start_ref_exact = 0;
  uint64_t start_ref_before_frame = 0;  // exact bursts with u0 before the upstream frame start
};

class UsEnv {
 public:
  explicit UsEnv(Harness& h);
  ~UsEnv();

  Harness& h;
  const UsBuild& build() const { return build_; }
  const UsTiming& timing() const { return scheduler_.timing(); }

  // line: frames with consecutive SFCs behind `bit_offset` random bits
  void start_line(unsigned bit_offset, bool compat, uint64_t first_sfc, unsigned strobe_phase);
  // The same line from the model's frame generator and deserializer, so that
  // its frames can carry symbol errors and PSBd bit flips. The PSync must stay
  // intact, as the sync states here follow the PSync alone.
  void start_model_line(unsigned bit_offset, bool compat, uint64_t first_sfc, unsigned strobe_phase,
                        FrameErrorMaker errors);
  // SYNC_CTRL with the default counts and a new mode, written in a loss of
  // signal, so the deserializer keeps its slips
  void set_compat(bool compat);
  bool compat() const { return compat_; }
  bool model_line() const { return bool(model_serdes_); }
  // frame `index` of the model line, generated now when not yet sent
  const TxFrame& model_frame(uint64_t index);
  // a burst of random bits from `bit` of frame `index`, clear of its PSync
  // and PSBd and of the next frame's
  void add_line_burst(uint64_t index, uint64_t bit, unsigned length);
  // runs until sync and checks SYNC_STATUS; true when locked
  bool lock(uint64_t max_cycles = 200000);
  void reset_line(unsigned cycles = 20);

  // line conditions; a loss of sync that they cause starts the flush of
  // expect_flush() at its edge X
  void set_signal(bool present);
  // the line loses `bits` bits before the next word, so its frames move
  void drop_line_bits(unsigned bits) { drop_due_ += bits; }
  // rx_slip pulses since start_line()
  uint64_t slips() const { return slips_; }
  void break_psync(unsigned frames);
  // SFC of the next frame the line source starts
  void set_line_sfc(uint64_t sfc);
  bool in_sync() const { return sync_state_ == SyncState::kSync; }
  // a flush whose edge X lies in [first, last] (last kNoEdge until known):
  // grants without a verdict FLUSHED in order, bursts whose window had not
  // ended ABANDONED when tx_en was cut or never rose, every cut from an edge
  // in [X, X + 48) on. en_forced: tx_en is held low from X by the APB domain.
  void expect_flush(uint64_t first, uint64_t last, bool en_forced = false);
  void set_flush_last(uint64_t last);
  bool flushing() const { return flush_.active; }
  const std::vector<FrameArrival>& frames() const { return frames_; }
  // last frame that has arrived, or nullptr
  const FrameArrival* newest_frame() const { return frames_.empty() ? nullptr : &frames_.back(); }
  // runs until the given frame index has arrived plus `after` edges
  void run_to_frame(uint64_t index, uint64_t after);
  void run_to_edge(uint64_t edge);
  uint64_t frame_edges() const { return kFrameBits / build_.width; }
  // runs to a point where a timing register write cannot straddle a frame
  // arrival, so the frame it applies to is known
  void wait_register_window();
  uint64_t edge() const { return h.line_cycle(); }

  // registers; write() fails the test on PSLVERR
  void write(uint32_t address, uint32_t value);
  uint32_t read(uint32_t address);
  void set_enable(bool enable);
  void set_eq_delay(uint32_t value);
  void set_response_time(uint32_t value);
  void set_laser(unsigned lead, unsigned lag);
  void set_issue_lead(uint32_t value);
  void set_profile_count(uint32_t value);
  // writes the shadow bank and commits it; both banks end up equal
  void set_profiles(const std::vector<UsProfile>& profiles);
  // shadow bank writes and the commit as the block takes them while grants
  // refer to the shadow bank; commit_profiles() is true when the bank switched
  void write_shadow_profiles(const std::vector<UsProfile>& profiles);
  bool commit_profiles();
  bool profiles_pending() const;
  unsigned active_bank() const { return active_bank_; }
  const UsProfile& bank_profile(unsigned bank, unsigned profile) const { return banks_[bank & 1][profile & 7]; }
  const UsConfig& config() const { return config_; }
  uint32_t eq_delay() const { return eq_delay_.latest(); }
  uint32_t response_time() const { return response_.latest(); }

  // frame timing as the model holds it for a frame that has arrived
  UsFrameTiming frame_timing(const FrameArrival& frame) const;
  int64_t frame_start(const FrameArrival& frame) const;
  // u0 of a start word in a frame
  int64_t burst_start(const FrameArrival& frame, unsigned start) const;
  // u0 of a grant of the frame with the active bank's profiles, start_ref
  // included
  int64_t burst_u0(const FrameArrival& frame, const UsGrant& grant) const;

  // grants: queued in order, each driven from its edge on until accepted
  void submit(const UsGrant& grant, uint64_t not_before = 0);
  UsGrant make_grant(const FrameArrival& frame, unsigned start, unsigned length, unsigned profile, bool fec_on);
  unsigned next_tag() { return tag_++ & 0xFF; }
  uint64_t submitted() const { return submitted_; }
  size_t unsent() const { return to_send_.size(); }
  size_t unanswered() const { return pending_.size(); }
  size_t unfinished() const { return bursts_.size(); }
  bool idle() const { return to_send_.empty() && pending_.empty() && bursts_.empty(); }
  // runs until every grant has its verdict and every issued one its outcome
  bool drain(uint64_t max_cycles);

  // payload source
  void set_duty(Duty duty) { duty_ = duty; }
  void set_packet_chooser(std::function<PacketPlan(const UsGrant&)> chooser) { chooser_ = std::move(chooser); }
  PacketPlan random_packet(const UsGrant& grant, unsigned short_percent, unsigned long_percent,
                           unsigned stall_percent);

  // exact check of grant_req_ready against the queue count
  void set_ready_exact(bool exact) { ready_exact_ = exact; }
  // a source within the minimum duty and with whole packets never underruns
  void set_expect_no_underrun(bool expect) { expect_no_underrun_ = expect; }
  uint64_t ready_low_full_edges() const { return ready_low_full_; }
  unsigned queued() const { return unsigned(pending_.size()); }

  // verdict log, in order
  struct VerdictRecord {
    UsGrant grant;
    uint64_t edge;
    UsStatus status;
  };
  const std::vector<VerdictRecord>& verdict_log() const { return verdict_log_; }
  struct OutcomeRecord {
    unsigned tag;
    uint64_t edge;
    UsStatus status;
    bool length_mismatch;
  };
  const std::vector<OutcomeRecord>& outcome_log() const { return outcome_log_; }

  // sent bursts, descrambled, for the independent checks
  void set_dump(FILE* file) { dump_ = file; }
  const UsStats& stats() const { return stats_; }
  void report(const std::string& name) const;
  void finish();

 private:
  struct Pending {
    UsGrant grant;
    uint64_t accepted = 0;
    bool checked = false;
    bool edge_known = false;  // verdict.edge is the edge of the verdict
    bool missing_reported = false;
    bool flush_ok = false;    // accepted before X + 48 of a flush
    unsigned bank = 0;        // profile bank active at the check
    UsVerdict verdict;
    UsVerdict before_loss;    // checked on the table dropped by the loss
  };
  struct Flush {
    bool active = false;
    uint64_t first = 0;
    uint64_t zero_from = kNoEdge;  // X + 48 at the latest
    bool en_forced = false;
    bool flushed_seen = false;
    uint64_t epoch = 0;  // sync period of the table in force before the flush
  };
  struct Packet {
    uint64_t ordinal = 0;
    UsGrant grant;
    PacketPlan plan;
    std::vector<uint32_t> words;
    unsigned next_word = 0;
    unsigned beats_left_stall = 0;
    bool stalled = false;
    bool done = false;
  };
  struct Burst {
    uint64_t ordinal = 0;
    UsVerdict verdict;
    BitString seen;
    std::vector<UsPayloadWord> packet;
    bool packet_done = false;
    uint64_t tlast_edge = 0;
    bool window_done = false;
    uint64_t window_end_edge = 0;
    UsPayloadResult payload;
    int64_t frame_start = 0;
    bool en_faults = false;
    bool data_faults = false;
    bool outcome_seen = false;
    unsigned bank = 0;
    // flush in progress while the window was open
    bool at_loss = false;
    uint64_t cut_from = kNoEdge;
    uint64_t zero_from = kNoEdge;
    bool en_forced = false;
    uint64_t cut_edge = kNoEdge;
  };
  enum class SyncState { kHunt, kPresync, kSync };

  void on_rx(uint64_t cycle, uint64_t& data, bool& sd);
  void on_cycle(uint64_t cycle, const AxiBeat* beat, bool slip);
  void on_inputs(uint64_t cycle, LineInputs& in);
  void on_outputs(const LineOutputs& out);

  void handle_response(const LineOutputs& out);
  void advance_head(const LineOutputs& out);
  void check_head(Pending& head, uint64_t check_edge);
  void check_transmit(const LineOutputs& out);
  void finalize_window(Burst& burst);
  void close_windows(uint64_t edge);
  void take_beat(const LineOutputs& out);
  void drive_payload(uint64_t cycle, LineInputs& in);
  UsFrameTable table_at(uint64_t edge, bool settled, uint64_t epoch) const;
  void frame_arrived(FrameArrival& frame, uint64_t cycle);
  void lose_sync(uint64_t edge);
  void mark_at_loss(Burst& burst) const;
  void end_flush(uint64_t edge);
  void use_active_bank();
  void fail(const std::string& what) const;
  void begin_line(unsigned bit_offset, uint64_t first_sfc);
  uint64_t next_model_word();
  void retire_bursts();
  void dump_burst(const Burst& burst);

  UsBuild build_;
  UsScheduler scheduler_;
  UsConfig config_;
  UsProfile banks_[2][8];
  unsigned active_bank_ = 0;
  UsRegisterHistory eq_delay_{0};
  UsRegisterHistory response_{kResponseReset};

  // line
  std::unique_ptr<LineFrameSource> source_;
  std::unique_ptr<LineStream> model_stream_;
  std::unique_ptr<Serdes> model_serdes_;
  FrameErrorMaker model_errors_;
  bool line_on_ = false;
  bool strobe_on_ = false;
  bool compat_ = false;
  unsigned prefix_ = 0;
  unsigned __int128 buffer_ = 0;
  unsigned buffered_ = 0;
  uint64_t consumed_ = 0;  // source bits taken, dropped ones included
  uint64_t last_rx_word_ = 0;
  unsigned drop_due_ = 0;
  uint64_t next_frame_ = 0;
  uint64_t first_sfc_ = 0;
  uint64_t slips_ = 0;
  std::deque<uint64_t> slip_due_;
  std::vector<FrameArrival> frames_;
  uint64_t sfc_base_ = 0;        // SFC of frame sfc_base_index_, later ones counting up
  uint64_t sfc_base_index_ = 0;
  uint64_t broken_from_ = 0;     // frames whose PSync the source sends inverted
  uint64_t broken_to_ = 0;
  bool signal_ = true;
  bool signal_lost_ = false;     // in the block's loss of signal
  SyncState sync_state_ = SyncState::kHunt;
  unsigned sync_count_ = 0;      // confirmations, or missing PSyncs in sync
  uint64_t epoch_ = 0;
  Flush flush_;
  bool commit_in_progress_ = false;

  // grants
  std::deque<std::pair<UsGrant, uint64_t>> to_send_;
  bool driving_grant_ = false;
  std::deque<Pending> pending_;
  int64_t last_verdict_edge_ = -1;
  unsigned tag_ = 0;
  uint64_t submitted_ = 0;
  std::vector<VerdictRecord> verdict_log_;
  std::vector<OutcomeRecord> outcome_log_;
  bool ready_exact_ = false;
  bool expect_no_underrun_ = false;
  uint64_t room_edge_ = 0;
  uint64_t ready_low_full_ = 0;
  uint64_t issued_verdicts_seen_ = 0;

  // payload
  std::deque<Packet> packets_;
  Duty duty_ = Duty::kRandom;
  std::function<PacketPlan(const UsGrant&)> chooser_;
  std::array<unsigned, 16> duty_words_{};  // words taken in the last cycles with tready high
  unsigned duty_at_ = 0;
  int64_t duty_violation_edge_ = -1;
  bool tvalid_ = false;
  uint64_t last_tlast_edge_ = 0;
  bool tlast_this_edge_ = false;

  // transmit
  std::deque<Burst> bursts_;     // issued, window or outcome outstanding
  size_t first_open_ = 0;  // index in bursts_ of the first window not ended
  uint64_t model_issued_ = 0;
  int64_t last_window_last_ = INT64_MIN;
  int64_t last_u0_ = INT64_MIN;
  bool last_en_bit_ = false;
  std::deque<int64_t> en_rises_;  // upstream bits at which tx_en rose, latest last
  // bursts whose tx_en window was off, by the seen minus the model's rise
  std::map<int64_t, uint64_t> rise_shifts_;
  unsigned rise_reports_ = 0;

  FILE* dump_ = nullptr;
  UsStats stats_;
  unsigned tx_faults_ = 0;
  mutable unsigned faults_ = 0;
  bool active_ = true;
};

// A random burst profile: preamble, delimiter and up to max_repeats
// preamble repeats, and above six repeats the largest count a quarter of the
// time.
UsProfile random_profile(Harness& h, unsigned max_repeats);
std::vector<UsProfile> random_profiles(Harness& h, unsigned count, unsigned max_repeats);

}  // namespace us

#endif
