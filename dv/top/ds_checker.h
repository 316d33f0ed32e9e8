#ifndef HBL_DV_TOP_DS_CHECKER_H
#define HBL_DV_TOP_DS_CHECKER_H

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "common.h"
#include "cover_points.h"
#include "harness.h"
#include "hbl_model.h"

namespace ds {

using namespace hbl_model;

constexpr uint32_t kRegSyncCtrl = HBL_SYNC_CTRL_OFFSET;
constexpr uint32_t kRegLosCtrl = HBL_LOS_CTRL_OFFSET;
constexpr uint32_t kRegSyncStatus = HBL_SYNC_STATUS_OFFSET;
constexpr uint32_t kRegSfcLo = HBL_SFC_LO_OFFSET;
constexpr uint32_t kRegSfcHi = HBL_SFC_HI_OFFSET;
constexpr uint32_t kRegPonidLo = HBL_PONID_LO_OFFSET;
constexpr uint32_t kRegPonidHi = HBL_PONID_HI_OFFSET;
constexpr uint32_t kRegIrqStatus = HBL_IRQ_STATUS_OFFSET;
constexpr uint32_t kRegBerInterval = HBL_BER_INTERVAL_OFFSET;
constexpr uint32_t kRegSfSet = HBL_SF_SET_OFFSET;
constexpr uint32_t kRegSfClear = HBL_SF_CLEAR_OFFSET;
constexpr uint32_t kRegSdSet = HBL_SD_SET_OFFSET;
constexpr uint32_t kRegSdClear = HBL_SD_CLEAR_OFFSET;
constexpr uint32_t kRegStatsStatus = HBL_STATS_STATUS_OFFSET;
constexpr uint32_t kRegSnapshot = HBL_SNAPSHOT_OFFSET;
constexpr uint32_t kRegCounters = HBL_CORRECTED_SYMBOLS_OFFSET;
// the downstream events, SYNC_GAINED to INTERVAL_DONE
constexpr uint32_t kAllEvents = (HBL_IRQ_INTERVAL_DONE << 1) - 1;

inline const char* counter_name(unsigned index) {
  static const char* const names[11] = {"CORRECTED_SYMBOLS", "CORRECTED_BITS", "UNCORRECTABLE_CWS",
                                        "FRAMES_DELIVERED",  "FRAMES_DISCARDED", "FRAMES_TRUNCATED",
                                        "PSYNC_MISSED",      "SFC_HEC_FAILS",   "PONID_HEC_FAILS",
                                        "SFC_JUMPS",         "BER_LAST"};
  return index < 11 ? names[index] : "?";
}

inline std::string event_list(uint32_t mask) {
  std::string out;
  for (unsigned i = 0; i < kEventCount; ++i) {
    if (mask & (1u << i)) out += std::string(out.empty() ? "" : ",") + event_name(i);
  }
  return out.empty() ? "none" : out;
}

// a 64-bit mask with exactly `count` bits set
inline uint64_t random_flips(Harness& h, unsigned count) {
  uint64_t mask = 0;
  while (unsigned(__builtin_popcountll(mask)) < count) mask |= uint64_t(1) << h.random_below(64);
  return mask;
}

// Scoreboard of the AXI4-Stream output. It checks the invariants of the
// delivery port on its own, and every beat against the predictor.

class DsChecker {
 public:
  DsChecker(Harness& h, Predictor& predictor, const LineStream* line)
      : h_(h), predictor_(predictor), line_(line), words_per_cw_(kRsK * 8 / unsigned(h.width())) {}

  // allow whole predicted frames to be skipped before a delivered one (late lock)
  void set_late_lock(bool allowed) { late_lock_ = allowed; }
  void set_dump(FILE* file) { dump_ = file; }

  void beat(const AxiBeat& beat) {
    check_stream(beat);
    pending_.push_back(beat);
    compare_ready();
  }

  void finish() {
    predictor_.finish();
    compare_ready();
    if (!pending_.empty()) {
      fail_once("extra beats: " + std::to_string(pending_.size()) + " delivered beats with no predicted codeword, first " +
                describe(pending_.front()));
    }
    auto& codewords = predictor_.codewords();
    if (late_lock_) {
      while (!codewords.empty() && beat_index_ == 0 && codewords.front().cw_index == 0) skip_frame();
    }
    if (!codewords.empty() && !stopped_) {
      const PredictedCodeword& first = codewords.front();
      fail_once("missing " + std::to_string(codewords.size()) + " predicted codewords, first frame " +
                std::to_string(first.frame_seq) + " SFC " + hex(first.sfc) + " codeword " +
                std::to_string(first.cw_index) + " word " + std::to_string(beat_index_));
    }
    if (in_frame_) fail_once("stream ended inside a frame (no TLAST after cw_index " + std::to_string(last_cw_) + ")");
  }

  uint64_t beats() const { return beats_; }
  uint64_t frames() const { return frames_; }
  uint64_t codewords() const { return codewords_checked_; }
  uint64_t skipped_frames() const { return skipped_frames_; }
  const std::vector<uint64_t>& delivered_sfcs() const { return delivered_sfcs_; }

 private:
  std::string describe(const AxiBeat& b) const {
    std::ostringstream out;
    out << "cycle " << b.cycle << " cw_index " << b.cw_index << " data " << hex(b.data) << " sof " << b.sof
        << " last " << b.last << " truncated " << b.truncated << " uncorrectable " << b.uncorrectable
        << " corrected " << b.corrected << " sfc " << hex(b.sfc);
    return out.str();
  }

  void fail_once(const std::string& what) {
    if (++failures_ <= 8) h_.fail("ds: " + what);
  }

  // invariants of the port, independent of the prediction
  void check_stream(const AxiBeat& b) {
    ++beats_;
    if (!in_frame_) {
      if (!b.sof || b.cw_index != 0) fail_once("frame does not start with sof on codeword 0: " + describe(b));
      in_frame_ = true;
      last_cw_ = b.cw_index;
      word_in_cw_ = 0;
      cw_flags_ = b;
      ++frames_;
      delivered_sfcs_.push_back(b.sfc);
    } else {
      if (b.sof) fail_once("sof inside a frame: " + describe(b));
      if (b.sfc != 0) fail_once("sfc not 0 after the first beat: " + describe(b));
      if (word_in_cw_ == words_per_cw_) {
        if (b.cw_index != last_cw_ + 1) fail_once("codeword skipped or repeated: " + describe(b));
        last_cw_ = b.cw_index;
        word_in_cw_ = 0;
        cw_flags_ = b;
      } else if (b.cw_index != last_cw_) {
        fail_once("codeword cut short: " + describe(b));
        last_cw_ = b.cw_index;
        word_in_cw_ = 0;
        cw_flags_ = b;
      }
    }
    if (b.cw_index >= kCodewords) fail_once("cw_index out of range: " + describe(b));
    if (b.corrected > kRsT) fail_once("corrected above 16: " + describe(b));
    if (b.uncorrectable && b.corrected != 0) fail_once("uncorrectable codeword with corrected set: " + describe(b));
    if (b.corrected != cw_flags_.corrected || b.uncorrectable != cw_flags_.uncorrectable) {
      fail_once("status changes inside a codeword: " + describe(b));
    }
    ++word_in_cw_;
    bool cw_end = word_in_cw_ == words_per_cw_;
    if (b.last && !cw_end) fail_once("TLAST inside a codeword: " + describe(b));
    if (b.truncated && !b.last) fail_once("truncated without TLAST: " + describe(b));
    if (b.last && !b.truncated && b.cw_index != kCodewords - 1) fail_once("TLAST before codeword 626: " + describe(b));
    if (cw_end && b.cw_index == kCodewords - 1 && !b.last) fail_once("no TLAST on codeword 626: " + describe(b));
    if (b.last) in_frame_ = false;
  }

  void skip_frame() {
    auto& codewords = predictor_.codewords();
    uint64_t seq = codewords.front().frame_seq;
    while (!codewords.empty() && codewords.front().frame_seq == seq) codewords.pop_front();
    ++skipped_frames_;
  }

  void compare_ready() {
    auto& codewords = predictor_.codewords();
    while (!pending_.empty() && !codewords.empty() && !stopped_) {
      const AxiBeat& b = pending_.front();
      if (late_lock_ && beat_index_ == 0 && b.sof) {
        // only a frame that the line really carried may be delivered
        while (!codewords.empty() && codewords.front().cw_index == 0 && codewords.front().sfc != b.sfc) skip_frame();
        if (codewords.empty()) break;
      }
      PredictedCodeword& cw = codewords.front();
      bool last_word = beat_index_ + 1 == words_per_cw_;
      if (last_word && !cw.final) break;
      PredictedBeat expected = beat_of(cw, beat_index_, h_.width());
      if (beat_index_ == 0) {
        dut_flags_ = b;
        std::memset(dut_data_, 0, sizeof dut_data_);
      }
      unsigned bytes = unsigned(h_.width() / 8);
      for (unsigned i = 0; i < bytes; ++i) {
        dut_data_[beat_index_ * bytes + i] = uint8_t(b.data >> (8 * (bytes - 1 - i)));
      }
      if (beat_index_ == 0) check_latency(cw, b);
      compare(b, expected, cw);
      pending_.pop_front();
      if (++beat_index_ == words_per_cw_) {
        check_codeword(cw);
        codewords.pop_front();
        beat_index_ = 0;
      }
    }
  }

  void compare(const AxiBeat& b, const PredictedBeat& e, const PredictedCodeword& cw) {
    if (b.data == e.data && b.last == e.last && b.sfc == e.sfc && b.cw_index == e.cw_index &&
        b.corrected == e.corrected && b.uncorrectable == e.uncorrectable && b.truncated == e.truncated &&
        b.sof == e.sof) {
      return;
    }
    std::ostringstream diff;
    if (b.data != e.data) diff << " data " << hex(e.data) << "/" << hex(b.data);
    if (b.last != e.last) diff << " last " << e.last << "/" << b.last;
    if (b.sfc != e.sfc) diff << " sfc " << hex(e.sfc) << "/" << hex(b.sfc);
    if (b.cw_index != e.cw_index) diff << " cw_index " << e.cw_index << "/" << b.cw_index;
    if (b.corrected != e.corrected) diff << " corrected " << e.corrected << "/" << b.corrected;
    if (b.uncorrectable != e.uncorrectable) diff << " uncorrectable " << e.uncorrectable << "/" << b.uncorrectable;
    if (b.truncated != e.truncated) diff << " truncated " << e.truncated << "/" << b.truncated;
    if (b.sof != e.sof) diff << " sof " << e.sof << "/" << b.sof;
    if (diff.str().empty()) return;
    fail_once("beat differs from the model (expected/seen) in frame " + std::to_string(cw.frame_seq) + " SFC " +
              hex(cw.sfc) + " codeword " + std::to_string(cw.cw_index) + " word " + std::to_string(beat_index_) +
              " at cycle " + std::to_string(b.cycle) + ":" + diff.str());
    if (++mismatches_ >= 4) {
      // the streams are out of step, further beats would only repeat this
      stopped_ = true;
      h_.fail("ds: stopped comparing after " + std::to_string(mismatches_) + " differing beats");
    }
  }

  // The latency from a codeword's first line bit to its first beat is fixed
  // for one lock.
  void check_latency(const PredictedCodeword& cw, const AxiBeat& b) {
    int64_t latency = int64_t(b.cycle) - int64_t(cw.first_cycle);
    auto it = latency_.find(cw.segment);
    if (it == latency_.end()) {
      latency_[cw.segment] = latency;
      if (latency <= 0) fail_once("beat before its codeword was received: " + describe(b));
      return;
    }
    if (it->second != latency && ++latency_faults_ <= 3) {
      fail_once("decode latency " + std::to_string(latency) + " cycles for codeword " + std::to_string(cw.cw_index) +
                " of frame " + std::to_string(cw.frame_seq) + ", " + std::to_string(it->second) +
                " earlier in the same lock");
    }
  }

  // Every delivered codeword is a codeword within 16 symbols of what was
  // received, or it is flagged and delivered as received.
  void check_codeword(const PredictedCodeword& cw) {
    ++codewords_checked_;
    const unsigned failures_before = failures_;
    uint8_t word[kRsN];
    std::memcpy(word, dut_data_, kRsK);
    if (dut_flags_.uncorrectable) {
      if (std::memcmp(dut_data_, cw.received.data(), kRsK) != 0) {
        fail_once("flagged codeword not delivered as received: frame " + std::to_string(cw.frame_seq) + " codeword " +
                  std::to_string(cw.cw_index));
      }
    } else {
      rs_encode(word, word + kRsK);
      unsigned distance = 0;
      for (unsigned i = 0; i < kRsN; ++i) distance += word[i] != cw.received[i];
      if (distance > kRsT || distance != dut_flags_.corrected) {
        fail_once("delivered codeword " + std::to_string(cw.cw_index) + " of frame " + std::to_string(cw.frame_seq) +
                  " lies " + std::to_string(distance) + " symbols from the received word, corrected says " +
                  std::to_string(dut_flags_.corrected));
      }
    }
    if (line_ && !cw.rs.uncorrectable) {
      const TxFrame* frame = line_->frame_at(uint64_t(cw.frame_line_bit));
      unsigned injected = 0;
      if (frame) {
        for (const SymbolError& error : frame->spec.errors) injected += error.codeword == cw.cw_index;
      }
      if (frame && injected <= kRsT && frame->spec.decoys.empty() &&
          std::memcmp(cw.delivered.data(), &frame->payload[uint64_t(cw.cw_index) * kRsK], kRsK) != 0) {
        fail_once("model delivers other data than was sent in codeword " + std::to_string(cw.cw_index));
      }
    }
    if (line_ && failures_ == failures_before) cover_codeword(cw);
    if (dump_) {
      std::fprintf(dump_, "C %llu %u %d %u ", static_cast<unsigned long long>(cw.frame_seq), cw.cw_index,
                   dut_flags_.uncorrectable ? 1 : 0, dut_flags_.corrected);
      for (unsigned i = 0; i < kRsN; ++i) std::fprintf(dump_, "%02x", cw.received[i]);
      std::fputc(' ', dump_);
      for (unsigned i = 0; i < kRsK; ++i) std::fprintf(dump_, "%02x", dut_data_[i]);
      std::fputc('\n', dump_);
    }
  }

  // symbol errors sent in the codeword, counted once it has been checked
  void cover_codeword(const PredictedCodeword& cw) {
    const TxFrame* frame = line_->frame_at(uint64_t(cw.frame_line_bit));
    if (!frame || !frame->spec.decoys.empty()) return;
    unsigned injected = 0;
    for (const SymbolError& error : frame->spec.errors) injected += error.codeword == cw.cw_index;
    if (injected == 0) cover::hit("ds.cw_errors_0");
    else if (injected < kRsT) cover::hit("ds.cw_errors_1_15");
    else if (injected == kRsT) cover::hit("ds.cw_errors_16");
    else cover::hit("ds.cw_errors_17_up");
  }

  Harness& h_;
  Predictor& predictor_;
  const LineStream* line_;
  unsigned words_per_cw_;
  bool late_lock_ = false;
  FILE* dump_ = nullptr;

  std::deque<AxiBeat> pending_;
  unsigned beat_index_ = 0;
  uint8_t dut_data_[kRsK] = {};
  AxiBeat dut_flags_{};
  bool stopped_ = false;
  unsigned mismatches_ = 0;
  unsigned failures_ = 0;
  std::map<unsigned, int64_t> latency_;
  unsigned latency_faults_ = 0;

  bool in_frame_ = false;
  unsigned last_cw_ = 0;
  unsigned word_in_cw_ = 0;
  AxiBeat cw_flags_{};

  uint64_t beats_ = 0, frames_ = 0, codewords_checked_ = 0, skipped_frames_ = 0;
  std::vector<uint64_t> delivered_sfcs_;
};

// Line, SerDes, predictor and scoreboard wired to the harness.

class DsBench {
 public:
  DsBench(Harness& h, unsigned offset)
      : h(h),
        line(h.seed() * 7919 + 1),
        serdes(line, h.width(), offset, h.seed() * 104729 + 3),
        predictor(h.width()),
        checker(h, predictor, &line) {
    h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) {
      RxWord word = serdes.next(cycle);
      data = word.data;
      sd = word.sd;
      predictor.push(word);
      if (shadow) shadow->push(word);
      cover_state();
    };
    h.on_line_cycle = [this](uint64_t cycle, const AxiBeat* beat, bool slip) {
      if (slip) {
        serdes.slip_pulse(cycle);
        check_slip(cycle);
      }
      if (beat) checker.beat(*beat);
    };
    // leave the power-on loss of signal and clear what it raised
    h.run_line_cycles(8);
    h.apb_write(kRegIrqStatus, kAllEvents);
    predictor.clear_events();
  }

  ~DsBench() {
    h.rx_source = nullptr;
    h.on_line_cycle = nullptr;
  }

  // synchronizer transitions of the model, which the tests compare with
  // SYNC_STATUS and the events
  void cover_state() {
    const unsigned state = predictor.state();
    if (state == last_state_) return;
    static const char* const names[3] = {"hunt", "presync", "sync"};
    if (last_state_ < 3 && state < 3) {
      std::string bin = std::string("ds.sync_") + names[last_state_] + "_to_" + names[state];
      if (state == 0 && last_state_ == 2) bin += predictor.los() ? "_los" : "_lof";
      cover::hit(bin);
    }
    last_state_ = state;
  }

  // HEC flips of the frames sent in each sync period, and the SFC sequence
  // as the prediction sees it: wraparound, forward and backward jumps. A
  // period runs from the frame that confirmed sync to the frame before the
  // next period's candidate.
  void cover_frames() {
    const auto& frames = line.frames();
    std::vector<size_t> starts;
    for (const SyncRecord& record : predictor.syncs()) {
      for (size_t i = 0; i < frames.size(); ++i)
        if (int64_t(frames[i].line_bit) == record.line_bit) starts.push_back(i);
    }
    for (size_t period = 0; period < starts.size(); ++period) {
      const size_t end = period + 1 < starts.size() ? starts[period + 1] - 1 : frames.size();
      bool known = false;
      uint64_t predicted = 0;
      for (size_t i = starts[period]; i < end; ++i) {
        const FrameSpec& spec = frames[i].spec;
        const unsigned sfc_flips = unsigned(__builtin_popcountll(spec.sfc_flip));
        const unsigned ponid_flips = unsigned(__builtin_popcountll(spec.ponid_flip));
        if (sfc_flips <= 3) cover::hit("ds.hec_sfc_flips_" + std::to_string(sfc_flips));
        if (ponid_flips <= 3) cover::hit("ds.hec_ponid_flips_" + std::to_string(ponid_flips));
        if (sfc_flips < 3) {
          const uint64_t sfc = spec.sfc & kFieldMask;
          if (known && sfc != predicted) {
            const uint64_t ahead = (sfc - predicted) & kFieldMask;
            cover::hit(ahead < (kFieldMask >> 1) ? "ds.sfc_jump_forward" : "ds.sfc_jump_backward");
          } else if (known && sfc == 0) {
            cover::hit("ds.sfc_wrap");
          }
          known = true;
          predicted = sfc;
        }
        predicted = (predicted + 1) & kFieldMask;
      }
    }
  }

  int width() const { return h.width(); }
  unsigned words_per_frame() const { return unsigned(kFrameBits / unsigned(h.width())); }
  unsigned words_per_cw() const { return kCodewordBits / unsigned(h.width()); }

  void write_sync_config(const SyncConfig& config) {
    if (h.apb_write(kRegSyncCtrl, config.to_register())) h.fail("ds: SYNC_CTRL write failed");
    if (h.apb_write(kRegLosCtrl, config.los_run & HBL_LOS_CTRL_LOS_RUN_MASK)) h.fail("ds: LOS_CTRL write failed");
    compat_ = config.compat;
    SyncConfig stored = config;
    stored.psync_dist = std::min(stored.psync_dist, h.max_psync_dist());
    predictor.set_sync_config(stored);
    if (shadow) shadow->set_sync_config(stored);
  }

  // rx_slip: single-cycle pulses at least 32 cycles apart, in compatibility
  // mode only
  void check_slip(uint64_t cycle) {
    ++slip_pulses;
    if (slip_faults_ >= 3) return;
    std::string fault;
    if (!compat_) fault = "rx_slip pulsed in internal mode";
    if (slip_pulses > 1 && cycle - last_slip_ < 32) {
      fault = "rx_slip pulses " + std::to_string(cycle - last_slip_) + " cycles apart";
    }
    if (!fault.empty()) {
      h.fail("ds: " + fault + " at cycle " + std::to_string(cycle));
      ++slip_faults_;
    }
    last_slip_ = cycle;
  }

  void write_stats_config(const StatsConfig& config) {
    bool error = h.apb_write(kRegBerInterval, config.ber_interval);
    error |= h.apb_write(kRegSfSet, config.sf_set);
    error |= h.apb_write(kRegSfClear, config.sf_clear);
    error |= h.apb_write(kRegSdSet, config.sd_set);
    error |= h.apb_write(kRegSdClear, config.sd_clear);
    if (error) h.fail("ds: statistics register write failed");
    predictor.set_stats_config(config);
    if (shadow) shadow->set_stats_config(config);
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (h.apb_read(address, value)) h.fail("ds: read of " + hex(address) + " failed");
    return value;
  }

  // runs until the SerDes has produced the given word (counted from start)
  void run_to_word(uint64_t word) {
    uint64_t now = serdes.words_since_start();
    if (word > now) h.run_line_cycles(word - now);
  }

  // runs until the last bit of a frame has been received, so that a loss of
  // signal from the next word on leaves the frame complete
  void run_past_frame(const TxFrame& frame) { run_to_word(serdes.word_of(frame.line_bit + kFrameBits - 1) + 1); }

  // SYNC_STATUS against the expected state, offset (when given) and loss flag
  void expect_sync_status(unsigned state, int offset, bool los, const std::string& where) {
    uint32_t status = read(kRegSyncStatus);
    unsigned seen_state = HBL_FIELD_GET(status, HBL_SYNC_STATUS_STATE);
    bool seen_los = HBL_FIELD_GET(status, HBL_SYNC_STATUS_LOS);
    unsigned seen_offset = HBL_FIELD_GET(status, HBL_SYNC_STATUS_BIT_OFFSET);
    if (seen_state != state || seen_los != los || (offset >= 0 && seen_offset != unsigned(offset))) {
      h.fail("ds: SYNC_STATUS " + where + " is state " + std::to_string(seen_state) + " los " +
             std::to_string(seen_los) + " offset " + std::to_string(seen_offset) + ", expected state " +
             std::to_string(state) + " los " + std::to_string(los) +
             (offset >= 0 ? " offset " + std::to_string(offset) : std::string()));
    }
  }

  // ends the line with a loss of signal, lets the decoder drain, then checks
  // the stream, the counters, the interrupt status and the PSBd registers
  void finish(bool check_registers = true) {
    serdes.add_loss(serdes.words_since_start(), UINT64_MAX / 2, Serdes::Loss::kSdLow);
    h.run_line_cycles(4 * words_per_cw() + 200);
    checker.finish();
    if (!check_registers) return;
    check_counters();
    uint32_t status = read(kRegIrqStatus) & kAllEvents;
    uint32_t expected = predictor.event_mask();
    if (status != expected) {
      h.fail("ds: IRQ_STATUS " + event_list(status) + ", model " + event_list(expected));
    }
    if (predictor.ponid_known() || predictor.frames_in_sync() > 0) check_psbd_registers();
    uint32_t stats = read(kRegStatsStatus) & (HBL_STATS_STATUS_SF_MASK | HBL_STATS_STATUS_SD_MASK);
    uint32_t expected_stats =
        HBL_FIELD_SET(HBL_STATS_STATUS_SF, predictor.sf()) | HBL_FIELD_SET(HBL_STATS_STATUS_SD, predictor.sd());
    if (stats != expected_stats) {
      h.fail("ds: STATS_STATUS " + std::to_string(stats) + ", model " + std::to_string(expected_stats));
    }
    expect_sync_status(0, -1, true, "after the final loss of signal");
    if (!h.failed()) cover_frames();
  }

  void check_counters() {
    if (h.apb_write(kRegSnapshot, HBL_SNAPSHOT_TAKE_MASK)) h.fail("ds: SNAPSHOT write failed");
    auto expected = predictor.counters().as_array();
    for (unsigned i = 0; i < expected.size(); ++i) {
      uint32_t value = read(kRegCounters + 4 * i);
      if (value != expected[i]) {
        h.fail(std::string("ds: counter ") + counter_name(i) + " reads " + std::to_string(value) + ", model " +
               std::to_string(expected[i]));
      }
    }
  }

  void check_psbd_registers() {
    uint64_t sfc = read(kRegSfcLo);
    sfc |= uint64_t(read(kRegSfcHi) & HBL_SFC_HI_SFC_MASK) << 32;
    uint64_t ponid = read(kRegPonidLo);
    uint32_t ponid_hi = read(kRegPonidHi);
    ponid |= uint64_t(ponid_hi & HBL_PONID_HI_PONID_MASK) << 32;
    bool known = HBL_FIELD_GET(ponid_hi, HBL_PONID_HI_KNOWN);
    if (sfc != predictor.last_sfc()) {
      h.fail("ds: SFC register " + hex(sfc) + ", model " + hex(predictor.last_sfc()));
    }
    if (known != predictor.ponid_known() || (known && ponid != predictor.ponid())) {
      h.fail("ds: PON-ID register " + hex(ponid) + " known " + std::to_string(known) + ", model " +
             hex(predictor.ponid()) + " known " + std::to_string(predictor.ponid_known()));
    }
  }

  // the model's sync points against the expected frames
  void expect_syncs(const std::vector<uint64_t>& line_bits) {
    const auto& syncs = predictor.syncs();
    if (syncs.size() != line_bits.size()) {
      h.fail("ds: model declared sync " + std::to_string(syncs.size()) + " times, stimulus expects " +
             std::to_string(line_bits.size()));
    }
    for (size_t i = 0; i < syncs.size() && i < line_bits.size(); ++i) {
      if (syncs[i].line_bit != int64_t(line_bits[i])) {
        h.fail("ds: model sync " + std::to_string(i) + " at line bit " + std::to_string(syncs[i].line_bit) +
               ", stimulus expects " + std::to_string(line_bits[i]));
      }
    }
  }

  void report(const std::string& what) {
    std::printf("%s: %llu frames, %llu codewords, %llu beats delivered; model syncs %zu\n", what.c_str(),
                static_cast<unsigned long long>(checker.frames()),
                static_cast<unsigned long long>(checker.codewords()), static_cast<unsigned long long>(checker.beats()),
                predictor.syncs().size());
  }

  Harness& h;
  LineStream line;
  Serdes serdes;
  Predictor predictor;
  DsChecker checker;
  std::unique_ptr<Predictor> shadow;  // a second prediction, for information
  uint64_t slip_pulses = 0;

 private:
  bool compat_ = false;
  unsigned last_state_ = 0;
  uint64_t last_slip_ = 0;
  unsigned slip_faults_ = 0;
};

}  // namespace ds

#endif
