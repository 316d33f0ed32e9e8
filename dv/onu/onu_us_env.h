#ifndef HBL_DV_ONU_ONU_US_ENV_H
#define HBL_DV_ONU_ONU_US_ENV_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "onu_bench.h"
#include "us_model.h"
#include "xgtc_us_model.h"

namespace onu {

// upstream frame length in words
inline uint32_t us_frame_words(bool xgspon) { return xgspon ? 38880 : 9720; }

// a burst of a bandwidth map as the bandwidth map unit should hand it over
struct ExpectedBurst {
  UsGrant grant;
  std::vector<UsAllocation> allocations;
  uint64_t frame = 0;  // index of the line frame whose map opened it
  bool random_delay = false;
  uint32_t start_time = 0;  // as received, in the mode's unit
  // pair bank in force when the burst closed, and the delay it took
  unsigned pair_bank = 0;
  uint32_t sn_delay = 0;
};

// serial-number registers of the framing sublayer
constexpr uint32_t kSnDelayOffset = 0x114;
constexpr uint32_t kSnPairOffset = 0x118;
constexpr uint32_t kSnPairsUsedOffset = 0x378;
constexpr uint32_t kSnPairBankBit = 16;
constexpr uint32_t kSnPairBusyBit = 31;
constexpr uint32_t kSnDelayMask = 0xFFFF;
constexpr unsigned kIrqSnPairUsedBit = 17;

struct OnuUsStats {
  uint64_t descriptors = 0;
  uint64_t issued = 0;
  uint64_t rejected = 0;
  uint64_t sent = 0;
  uint64_t underrun = 0;
  uint64_t abandoned = 0;
  uint64_t requests = 0;
  uint64_t bursts_checked = 0;
  uint64_t bursts_exact = 0;
  uint64_t bursts_received = 0;
  uint64_t allocations = 0;
  uint64_t dbrus = 0;
  uint64_t ploams_fifo = 0;
  uint64_t ploams_default = 0;
  uint64_t sdus = 0;
  uint64_t start_ref_before_frame = 0;  // preamble begun before its upstream frame
  uint64_t budget_cuts = 0;
  uint64_t bursts_lost = 0;  // unfinished at a line reset
  uint64_t flushed = 0;
  uint64_t stale_rejected = 0;  // BAD_FRAME or other rejection after a loss
  uint64_t lost_bytes = 0;  // SDU bytes of bursts that ended UNDERRUN or ABANDONED
  uint64_t sn_bursts = 0;      // random-delay bursts sent and received
  uint64_t sn_messages = 0;    // of them with the default message of their bank
  uint64_t short_idle = 0;     // idle frames of PLI 0 seen by the OLT
  uint64_t pad_frames = 0;     // XGEM frames with padding seen by the OLT
  uint64_t pair_commits = 0;
  uint64_t pair_refusals = 0;
  // verdicts on the port, by status
  std::array<uint64_t, 16> verdicts{};
  uint64_t verdict_count(UsStatus status) const { return verdicts[unsigned(status) & 15]; }
};

// Upstream checks of hbl_onu: descriptors and allocation lists against the
// bench's framing sublayer model, verdicts and burst timing against the PHY
// model, SDU requests against the issued allocations, every packet against
// the packet predictor, the line bits against the burst the PHY model builds
// from the packet, every sent burst through the OLT receiver, and the lost
// burst and byte counts of each T-CONT at the end.
class OnuUsEnv {
 public:
  OnuUsEnv(OnuBench& bench, const SduSourceOptions& source_options);
  ~OnuUsEnv();

  Harness& h;
  OnuBench& bench;
  SduSource source;
  OltReceiver olt;

  // configuration, all of it before the line starts
  void set_alloc_entry(unsigned index, uint32_t alloc_id, bool random_delay, bool valid = true);
  void set_profiles(const std::vector<UsProfile>& profiles);
  void set_fec(unsigned mask);
  // serial-number pair: SN_DELAY staged, then the message and the delay
  // committed together into the bank not in force. The model refuses a
  // commit while that bank is referenced; the return is the expected
  // acceptance.
  void set_sn_delay(uint32_t delay);
  bool commit_pair(const PloamMessage& message, uint32_t delay);
  // the bank not in force is referenced by a burst not yet past its PLOAMu
  bool pair_busy() const;
  unsigned bank_in_force() const { return bank_in_force_; }
  uint32_t pair_delay(unsigned bank) const { return banks_[bank & 1].delay; }
  const PloamMessage& pair_message(unsigned bank) const { return banks_[bank & 1].message; }
  const UsRules& rules() const { return rules_; }
  void set_timing(uint32_t response, uint32_t eq_delay);
  // an EQ_DELAY write under traffic, in the middle of a frame so that the
  // frame it applies from is known
  void change_eq_delay(uint32_t eq_delay);
  void set_profile_count(uint32_t value);
  void set_laser(unsigned lead, unsigned lag);
  void set_issue_lead(uint32_t value);
  // SYNC_CTRL, in the design and in the PHY model, which take it while the
  // synchronizer hunts
  void set_sync(const SyncConfig& config);
  void set_ind(uint32_t value);
  // the dying_gasp input, held for the whole run
  void set_dying_gasp(bool asserted) { dying_gasp_ = asserted; }
  void enable();
  // PLOAMu messages: appended to the transmit FIFO, or made the default
  // with the delay staged
  void ploam_send(const PloamMessage& message);
  void ploam_default(const PloamMessage& message);

  unsigned alloc_ids() const { return alloc_ids_; }
  unsigned max_allocs() const { return max_allocs_; }
  unsigned ploam_tx_depth() const { return ploam_tx_depth_; }
  const UsBuild& build() const { return build_; }
  const UsConfig& config() const { return config_; }
  uint32_t frame_words() const { return us_frame_words(build_.xgspon); }
  // upstream bits per line cycle
  unsigned upstream_bits_per_cycle() const { return build_.width / build_.ratio(); }

  // a frame with the given map and idle XGEM fill; its bursts are predicted
  // by the bench's model as the PHY model delivers the map
  const TxFrame& send_map(const std::vector<Allocation>& map);
  void start();
  // runs until every frame is on the line and every burst has ended
  void run_out(uint64_t extra_cycles = 0);
  void finish();
  // A line reset of `cycles` edges at the current edge. Everything in flight
  // is dropped on both sides, and the configuration is written again. Call
  // it well clear of the next PSync, so that the rewrite is done before it.
  void line_reset(unsigned cycles);
  // A loss of signal of `words` line words from the next word on, which
  // flushes the PHY. Grants of frames from before it may then be FLUSHED or
  // BAD_FRAME instead of their verdict, and bursts whose window had not
  // ended may be ABANDONED, with any tx_en and tx_data in their window from
  // the loss on. Their packets must still be built in full.
  void signal_loss(uint64_t words);
  // SYNC_STATUS in sync, with the bit offset of the last frame that the
  // arrivals put in sync: the slips modulo W in compatibility mode, where
  // that frame must lie at bit 0 of its word, and its position otherwise
  void check_sync(const std::string& where);
  // rx_slip pulses since the line reset
  uint64_t slips() const { return slips_; }

  // a frame as the deserializer delivered it: the edge of the word holding
  // the PSync's first bit, the slips applied to that word modulo W, the
  // bit's position in it and the arrival T from the three
  struct FrameArrival {
    uint64_t psync_edge = 0;
    unsigned phase = 0;
    unsigned position = 0;
    int64_t arrival = 0;
    uint64_t sfc = 0;
    bool lost = false;  // its first PSync bit came in a lost word
    bool in_sync = false;
    uint64_t epoch = 0;
  };
  const std::vector<FrameArrival>& arrivals() const { return arrivals_; }

  // a burst's bits are on the line, or an SDU answer is being taken
  bool in_burst() const;
  bool mid_answer() const;
  // line edges since the last PSync
  uint64_t frame_position() const;
  void report(const std::string& what) const;

  // the stated rules allow UNDERRUN in the run
  void set_underrun_allowed(bool allowed) { underrun_allowed_ = allowed; }
  // SDUs are not compared where the source breaks its budget, as the framer
  // cuts the fragment and drops the rest of the answer
  void set_check_sdus(bool check) { check_sdus_ = check; }
  const OnuUsStats& stats() const { return stats_; }
  // no issued burst is unfinished, so no packet header is being built
  bool upstream_idle() const { return bursts_.empty(); }
  size_t ploam_queued() const { return ploam_fifo_.size(); }

 private:
  struct Pending {
    ExpectedBurst burst;
    uint64_t accepted = 0;
    bool checked = false;
    bool edge_known = false;
    bool missing_reported = false;
    UsVerdict verdict;
  };
  struct Burst {
    uint64_t ordinal = 0;
    ExpectedBurst expected;
    UsVerdict verdict;
    BitString seen;
    std::vector<UsPayloadWord> packet;
    bool packet_done = false;
    uint64_t tlast_edge = 0;
    bool window_done = false;
    uint64_t window_end_edge = 0;
    bool en_faults = false;
    std::vector<size_t> answers;  // index in source.answers(), per allocation
    bool outcome_seen = false;
    UsStatus outcome = UsStatus::kSent;
    bool length_mismatch = false;
    bool finalized = false;
    bool at_loss = false;  // window open at a loss of signal
  };
  struct Request {
    uint64_t ordinal;
    unsigned allocation;
    unsigned tcont;
    uint32_t budget;
  };

  void on_rx(uint64_t cycle, uint64_t& data, bool& sd);
  void on_cycle(uint64_t cycle, const AxiBeat* beat, bool slip);
  void on_inputs(uint64_t cycle, LineInputs& in);
  void on_outputs(const LineOutputs& out);
  void take_grant(const BwmapGrant& predicted);
  uint64_t next_sfc() const;
  void check_lost();
  void take_word(uint64_t cycle, bool lost);
  void frame_arrived(size_t index);
  void write_config();
  UsFrameTable table_at(uint64_t edge) const;
  void take_descriptor(const LineOutputs& out);
  void advance_head(const LineOutputs& out);
  void handle_response(const LineOutputs& out);
  void take_request(const LineOutputs& out);
  void take_payload(const LineOutputs& out);
  void check_transmit(const LineOutputs& out);
  void finalize(Burst& burst);
  void retire();
  Burst* find_burst(uint64_t ordinal);
  void fail(const std::string& what) const;

  std::function<void(uint64_t, uint64_t&, bool&)> inner_rx_;
  std::function<void(uint64_t, const AxiBeat*, bool)> inner_cycle_;
  UsBuild build_;
  UsRules rules_;
  UsScheduler scheduler_;
  UsConfig config_;
  UsRegisterHistory response_{HBL_RESPONSE_TIME_RESET};
  UsRegisterHistory eq_delay_{0};
  uint32_t ind_ = 0;
  bool dying_gasp_ = false;
  unsigned strobe_phase_ = 0;
  unsigned alloc_ids_ = 0;
  unsigned max_allocs_ = 0;
  unsigned ploam_tx_depth_ = 0;
  bool started_ = false;
  int64_t start_cycle_ = -1;
  std::vector<FrameArrival> arrivals_;
  uint64_t epoch_ = 0;  // line resets so far
  bool candidate_ = true;  // the next frame seen is the sync candidate
  bool lost_any_ = false;
  bool loss_ = false;
  uint64_t loss_edge_ = 0;
  uint64_t loss_end_edge_ = 0;
  SyncConfig sync_;
  SyncConfig sync_written_;
  bool sync_set_ = false;
  uint64_t slips_ = 0;
  int64_t last_slip_edge_ = -1;

  // configuration as written, for the rewrite after a line reset
  std::vector<UsProfile> profiles_;
  bool profiles_set_ = false;
  unsigned fec_ = 0;
  struct PairBank {
    PloamMessage message{};
    uint32_t delay = 0;
  };
  std::array<PairBank, 2> banks_{};
  unsigned bank_in_force_ = 0;
  uint32_t staged_delay_ = 0;
  bool referenced(unsigned bank) const;
  uint32_t response_written_ = HBL_RESPONSE_TIME_RESET;
  uint32_t eq_delay_written_ = 0;
  uint32_t laser_written_ = HBL_LASER_CTRL_RESET;
  uint32_t issue_lead_written_ = HBL_ISSUE_LEAD_RESET;
  uint32_t profile_count_written_ = 0;
  bool default_set_ = false;
  PloamMessage default_written_{};
  uint32_t default_delay_ = 0;
  uint32_t ind_written_ = 0;
  bool config_enable_ = false;

  size_t last_map_ = 0;  // line frame of the last map
  unsigned next_tag_ = 0;  // descriptors predicted since the line reset
  std::deque<ExpectedBurst> expected_;
  std::deque<Pending> pending_;
  int64_t last_verdict_edge_ = -1;
  std::deque<Burst> bursts_;
  uint64_t issued_ = 0;
  std::deque<Request> requests_;
  std::deque<PloamMessage> ploam_fifo_;
  bool underrun_allowed_ = false;
  bool check_sdus_ = true;

  // answers that reached the OLT in a sent burst, by request sequence
  std::vector<bool> sent_answers_;
  void lost(const Burst& burst);

  // TCONT_LOST and TCONT_LOST_BYTES since the line reset, per T-CONT
  std::vector<uint64_t> lost_bursts_;
  std::vector<uint64_t> lost_bytes_;

  OnuUsStats stats_;
  mutable unsigned faults_ = 0;
  unsigned tx_faults_ = 0;
};

// a random burst profile with the given preamble repeats
UsProfile onu_profile(Harness& h, unsigned repeats);

// distinct values below `bound`, none in `avoid`
std::vector<uint32_t> distinct(Harness& h, unsigned count, uint32_t bound, const std::vector<uint32_t>& avoid = {});
// fails the run when the stimulus gave fewer than `least` of `what`
void expect_at_least(Harness& h, const std::string& test, const std::string& what, uint64_t seen, uint64_t least);

}  // namespace onu

#endif
