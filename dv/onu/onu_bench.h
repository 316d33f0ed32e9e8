#ifndef HBL_DV_ONU_ONU_BENCH_H
#define HBL_DV_ONU_ONU_BENCH_H

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "common.h"
#include "cover_points.h"
#include "harness.h"
#include "hbl_model.h"
#include "hbl_xgtc_regs.h"
#include "xgtc_model.h"

namespace onu {

using namespace hbl_model;
using namespace hbl_model::xgtc;

constexpr uint64_t kPonid = 0x3C5A0F1E2D4ull;
// interval between the predictor's frame collections, in line cycles
constexpr uint64_t kCollectCycles = 128;

inline uint32_t xgtc_reg(uint32_t offset) { return HBL_XGTC_WINDOW + offset; }

// decryption counters in register order, then IRQ bit 18
constexpr unsigned kDecryptCounters = HBL_XGTC_XGEM_DECRYPT_COUNTERS;
constexpr uint32_t kDecryptCounterOffsets[kDecryptCounters] = {
    HBL_XGTC_XGEM_DECRYPTED_OFFSET(0),         HBL_XGTC_XGEM_DECRYPTED_OFFSET(1),
    HBL_XGTC_XGEM_DECRYPTED_OFFSET(2),         HBL_XGTC_XGEM_DECRYPTED_OFFSET(3),
    HBL_XGTC_XGEM_DROP_KEY_RESERVED_OFFSET,    HBL_XGTC_XGEM_DROP_KEY_INVALID_OFFSET,
    HBL_XGTC_XGEM_DROP_KEY_TYPE_OFFSET};
constexpr unsigned kFirstDropCounter = 4;
constexpr unsigned kIrqKeyDropShift = HBL_XGTC_IRQ_XGEM_KEY_DROP_SHIFT;
constexpr uint32_t kIrqMask = HBL_XGTC_IRQ_MASK;
static_assert(HBL_XGTC_KEY_SLOTS == kKeySlots, "key slots of the header and the model");

// The testbench's watcher of the key slots at the decryption stage's input
// calls this at the first line edge that sees a slot changed. Only one bench
// sets it at a time.
extern std::function<void(unsigned slot, bool valid, const aes::Key& key)> key_slot_watch;

// a PHY start above this, for a burst of profile 0, is not LATE under
// OnuBench::reject_grants() in XGS-PON
constexpr uint32_t kLateStartLimit = 32769;

// a field of the 106-bit TUSER, bits `low` up, from 32-bit words
inline uint64_t user_field(const std::array<uint32_t, 4>& words, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

inline XgemUser decode_user(const std::array<uint32_t, 4>& words) {
  XgemUser user;
  user.hdr_word = uint32_t(user_field(words, 0, 16));
  user.sfc = user_field(words, 16, 51);
  user.errored = user_field(words, 67, 1);
  user.omci = user_field(words, 68, 1);
  user.lf = user_field(words, 69, 1);
  user.options = uint32_t(user_field(words, 70, 18));
  user.key_index = unsigned(user_field(words, 88, 2));
  user.port_id = uint32_t(user_field(words, 90, 16));
  return user;
}

// The line, the PHY model and the framing sublayer model beside hbl_onu.
// Delivered frames are predicted as the PHY model finishes them, which can be
// after the design has sent their XGEM frames, so packets wait in the
// stream's scoreboard until their prediction is in.
class OnuBench {
 public:
  OnuBench(Harness& h, unsigned offset)
      : h(h),
        line(h.seed() * 7919 + 1),
        serdes(line, h.width(), offset, h.seed() * 104729 + 3),
        phy(h.width()),
        predictor(OnuConfig()),
        stream(h.width(), true) {
    h.rx_source = [this](uint64_t cycle, uint64_t& data, bool& sd) {
      const RxWord word = serdes.next(cycle);
      data = word.data;
      sd = word.sd;
      phy.push(word);
      if (phy.codewords().size() != codewords_seen_) {
        codewords_seen_ = phy.codewords().size();
        predict_head();
      }
      if (cycle % kCollectCycles == 0) collect();
    };
    h.on_line_cycle = [this](uint64_t cycle, const AxiBeat*, bool slip) {
      if (slip) serdes.slip_pulse(cycle);
    };
    h.on_xgem_beat = [this](const XgemStreamBeat& beat) { take_beat(beat); };
    stream.set_decrypt(&key_slots);
    key_slot_watch = [this](unsigned slot, bool valid, const aes::Key& key) { slot_seen(slot, valid, key); };
    strobe_phase = unsigned(h.random_below(4));
    h.us_source = [this](uint64_t cycle, LineInputs& in) {
      in.tx_strobe = !this->h.xgspon() && (cycle & 3) == strobe_phase;
    };
    h.on_line_outputs = [this](const LineOutputs& out) {
      grants.edge(out.link.grant_valid, out.link.grant_ready, out.link.grant);
      if (out.link.rsp_valid) cover::onu_response(out.link.rsp);
      if (on_outputs) on_outputs(out);
    };
    phy.set_keep_codewords(true);

    h.run_line_cycles(8);
    const uint32_t build = read(xgtc_reg(HBL_XGTC_BUILD_OFFSET));
    ports = HBL_FIELD_GET(build, HBL_XGTC_BUILD_XGEM_PORTS);
    ploam_depth = HBL_FIELD_GET(build, HBL_XGTC_BUILD_PLOAM_RX_DEPTH);
    alloc_ids = HBL_FIELD_GET(build, HBL_XGTC_BUILD_ALLOC_IDS);
    max_allocs = HBL_FIELD_GET(build, HBL_XGTC_BUILD_MAX_ALLOCS);
    if (ports == 0 || ploam_depth == 0 || alloc_ids == 0 || max_allocs == 0) h.fatal("onu: BUILD reads " + hex(build));
    config.ports.assign(ports, PortEntry());
    config.allocs.assign(alloc_ids, AllocEntry());
    config.ploam_depth = ploam_depth;
    config.xgspon = h.xgspon();
    config.us_frame_words = h.xgspon() ? 38880 : 9720;
    config.descriptor_fifo = h.max_grants();
    config.alloc_queue = max_allocs * (h.max_eqd_frames() + 2);
    predictor.config() = config;

    const SyncConfig sync;
    write(HBL_SYNC_CTRL_OFFSET, sync.to_register());
    write(HBL_LOS_CTRL_OFFSET, sync.los_run & HBL_LOS_CTRL_LOS_RUN_MASK);
    phy.set_sync_config(sync);
  }

  ~OnuBench() {
    h.rx_source = nullptr;
    h.on_line_cycle = nullptr;
    h.on_xgem_beat = nullptr;
    h.us_source = nullptr;
    h.on_line_outputs = nullptr;
    key_slot_watch = nullptr;
  }

  // registers

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (h.apb_read(address, value)) h.fail("onu: read of " + hex(address) + " failed");
    return value;
  }

  void write(uint32_t address, uint32_t value) {
    if (h.apb_write(address, value)) h.fail("onu: write of " + hex(address) + " failed");
  }

  // Writes the ONU-ID and the Port-ID table to the design at once, and to the
  // model for the frames from `from_sfc` on. The caller makes sure that no
  // frame between the write and that SFC depends on them.
  void configure(const OnuConfig& wanted, uint64_t from_sfc) {
    write(xgtc_reg(HBL_XGTC_ONU_ID_OFFSET), HBL_FIELD_SET(HBL_XGTC_ONU_ID_ONU_ID, wanted.onu_id) |
                                                HBL_FIELD_SET(HBL_XGTC_ONU_ID_VALID, wanted.onu_id_valid));
    for (unsigned p = 0; p < ports && p < wanted.ports.size(); ++p) {
      const PortEntry& entry = wanted.ports[p];
      const PortEntry& old = config.ports[p];
      if (entry.valid == old.valid && entry.port_id == old.port_id && entry.omci == old.omci &&
          entry.key_type == old.key_type) {
        continue;
      }
      write(xgtc_reg(HBL_XGTC_PORT_ENTRY_OFFSET(p)), port_entry(entry));
    }
    for (unsigned a = 0; a < alloc_ids && a < wanted.allocs.size(); ++a) {
      const AllocEntry& entry = wanted.allocs[a];
      const AllocEntry& old = config.allocs[a];
      if (entry.valid == old.valid && entry.alloc_id == old.alloc_id && entry.random_delay == old.random_delay) continue;
      write(xgtc_reg(HBL_XGTC_ALLOC_ENTRY_OFFSET(a)), alloc_entry(entry));
    }
    if (wanted.fec_on != config.fec_on) write(xgtc_reg(HBL_XGTC_FEC_CTRL_OFFSET), wanted.fec_on & 0xF);
    expect_config(wanted, from_sfc);
  }

  // the same for the model alone, where the caller has written the registers
  void expect_config(const OnuConfig& wanted, uint64_t from_sfc) {
    config.onu_id = wanted.onu_id;
    config.onu_id_valid = wanted.onu_id_valid;
    for (unsigned p = 0; p < ports && p < wanted.ports.size(); ++p) config.ports[p] = wanted.ports[p];
    for (unsigned a = 0; a < alloc_ids && a < wanted.allocs.size(); ++a) config.allocs[a] = wanted.allocs[a];
    config.fec_on = wanted.fec_on & 0xF;
    config.grants_held = wanted.grants_held;
    pending_configs_[from_sfc] = config;
  }

  static uint32_t port_entry(const PortEntry& entry) {
    return HBL_FIELD_SET(HBL_XGTC_PORT_ENTRY_PORT_ID, entry.port_id) | HBL_FIELD_SET(HBL_XGTC_PORT_ENTRY_OMCI, entry.omci) |
           HBL_FIELD_SET(HBL_XGTC_PORT_ENTRY_KEY_TYPE, entry.key_type & 3) |
           HBL_FIELD_SET(HBL_XGTC_PORT_ENTRY_VALID, entry.valid);
  }

  static uint32_t alloc_entry(const AllocEntry& entry) {
    return HBL_FIELD_SET(HBL_XGTC_ALLOC_ENTRY_ALLOC_ID, entry.alloc_id) |
           HBL_FIELD_SET(HBL_XGTC_ALLOC_ENTRY_RANDOM_DELAY, entry.random_delay) |
           HBL_FIELD_SET(HBL_XGTC_ALLOC_ENTRY_VALID, entry.valid);
  }

  // Serial-number pair: the message into PLOAM_TX_DATA, the delay into
  // SN_DELAY, then the commit, in the design at once and in the model before
  // frame `from_sfc`. The caller commits between frames, with every list of
  // the maps before dropped or held, so that the model knows the references.
  void commit_pair(const PloamMessage& message, uint32_t delay, uint64_t from_sfc) {
    stage_pair(message, delay);
    write(xgtc_reg(HBL_XGTC_PLOAM_TX_CTRL_OFFSET), HBL_XGTC_PLOAM_TX_CTRL_DEFAULT_MASK);
    pending_commits_.emplace(from_sfc, PendingCommit{message, delay & kSnDelayMask, false});
    delay_bound = std::max(delay_bound, delay & kSnDelayMask);
  }

  // the model alone, for a commit the caller wrote and knows was accepted
  void expect_pair(uint32_t delay, uint64_t from_sfc, const PloamMessage& message = PloamMessage{}) {
    pending_commits_.emplace(from_sfc, PendingCommit{message, delay & kSnDelayMask, true});
  }

  // PLOAM_TX_DATA and SN_DELAY alone, which change nothing in force
  void stage_pair(const PloamMessage& message, uint32_t delay) {
    for (unsigned k = 0; k < 12; ++k) {
      const uint8_t* word = &message[4 * k];
      write(xgtc_reg(HBL_XGTC_PLOAM_TX_DATA_OFFSET(k)), uint32_t(word[0]) << 24 | uint32_t(word[1]) << 16 |
                                                            uint32_t(word[2]) << 8 | word[3]);
    }
    write(xgtc_reg(HBL_XGTC_SN_DELAY_OFFSET), delay & kSnDelayMask);
    staged_delay = delay & kSnDelayMask;
  }

  // commits refused since the line reset, which raise PLOAM_TX_REFUSED
  uint64_t refused_since_reset() const { return refused_; }

  // SN_PAIR and the PLOAM_DEFAULT window against the model, between frames
  void check_pair(const std::string& where) {
    const uint32_t pair = read(xgtc_reg(HBL_XGTC_SN_PAIR_OFFSET));
    if (pair != predictor.sn_pair_register()) {
      h.fail("onu: " + where + ": SN_PAIR reads " + hex(pair) + ", model " + hex(predictor.sn_pair_register()));
    }
    const PloamMessage& message = predictor.pair_message();
    for (unsigned k = 0; k < 12; ++k) {
      const uint8_t* word = &message[4 * k];
      const uint32_t want = uint32_t(word[0]) << 24 | uint32_t(word[1]) << 16 | uint32_t(word[2]) << 8 | word[3];
      const uint32_t value = read(xgtc_reg(HBL_XGTC_PLOAM_DEFAULT_OFFSET(k)));
      if (value != want) {
        h.fail("onu: " + where + ": PLOAM_DEFAULT" + std::to_string(k) + " reads " + hex(value) + ", model " + hex(want));
        break;
      }
    }
  }

  // Models of a line reset: the SerDes drops its slips, the PHY model starts
  // again from hunt, the framing sublayer model and the descriptor
  // scoreboard lose what is in flight, and the configuration is back at its
  // reset values. Frames finished before it are predicted first.
  void line_reset_models() {
    predict_now();
    take_cut_packets();
    feed_stream(true);
    cover_port_counts();
    stream.line_reset();
    predicted_sfcs_.clear();
    key_slots.line_reset(h.line_cycle());
    pending_keys_.clear();
    staged_key_ = aes::Key{};
    serdes.line_reset();
    phy = Predictor(h.width());
    phy.set_keep_codewords(true);
    phy.set_sync_config(SyncConfig());
    codewords_seen_ = 0;
    head_open_ = false;
    head_taking_ = false;
    head_frame_ = kNoFrame;
    predictor.line_reset();
    grants.line_reset();
    for (PortEntry& entry : config.ports) entry = PortEntry();
    for (AllocEntry& entry : config.allocs) entry = AllocEntry();
    config.onu_id = 0;
    config.onu_id_valid = false;
    config.fec_on = 0;
    config.grants_held = false;
    pending_configs_.clear();
    pending_commits_.clear();
    refused_ = 0;
    staged_delay = 0;
    pending_releases_.clear();
    pops_after_.clear();
  }

  // key registers

  // Stages `key` in KEY_DATA0..3 (unless `stage` is false, which commits the
  // staging register as it stands) and commits it to `slot` with the valid
  // bit, or clears the slot. The model takes the new contents from the cycle
  // that the watcher of the slots reports.
  void commit_key(unsigned slot, bool valid, const aes::Key& key, bool stage = true) {
    if (valid && stage) {
      for (unsigned k = 0; k < 4; ++k) {
        const uint8_t* word = &key[4 * k];
        write(xgtc_reg(HBL_XGTC_KEY_DATA_OFFSET(k)),
              uint32_t(word[0]) << 24 | uint32_t(word[1]) << 16 | uint32_t(word[2]) << 8 | word[3]);
      }
      staged_key_ = key;
    }
    // The slot can change before the write completes, so the commit is
    // expected first. One that leaves the slot as it was changes nothing the
    // watcher sees.
    KeySlot wanted;
    wanted.valid = valid;
    wanted.key = valid ? staged_key_ : aes::Key{};
    staged_key_ = aes::Key{};
    ++key_commits;
    if (!(wanted == newest_slot(slot & 3))) pending_keys_.push_back({slot & 3, wanted});
    write(xgtc_reg(HBL_XGTC_KEY_COMMIT_OFFSET),
          HBL_FIELD_SET(HBL_XGTC_KEY_COMMIT_SLOT, slot & 3) | HBL_FIELD_SET(HBL_XGTC_KEY_COMMIT_VALID, valid));
  }

  void clear_key(unsigned slot) { commit_key(slot, false, aes::Key{}); }

  // runs until every commit written has reached the slots
  void wait_keys(uint64_t limit = 512) {
    for (uint64_t i = 0; i < limit && !pending_keys_.empty(); ++i) h.run_line_cycles(1);
    if (!pending_keys_.empty()) {
      h.fail("onu: a commit of key slot " + std::to_string(pending_keys_.front().slot) + " never reached the slots");
      pending_keys_.clear();
    }
  }

  // KEY_STATUS as the model's slots give it
  uint32_t key_status() const {
    uint32_t status = 0;
    for (unsigned slot = 0; slot < kKeySlots; ++slot) status |= uint32_t(newest_slot(slot).valid) << slot;
    return status;
  }

  // predictions of every frame, or frame map, that the PHY model has finished
  void predict_now() {
    predict_head();
    collect();
  }

  // US_CTRL.enable. With it at 0 the PHY takes no descriptor and the framer
  // pops no list, so the model holds them from frame `from_sfc` on. Either
  // way every descriptor and list of the frames before is gone by then.
  void enable_upstream(bool enable, uint64_t from_sfc) {
    write(HBL_US_CTRL_OFFSET, enable ? HBL_US_CTRL_ENABLE_MASK : 0);
    OnuConfig wanted = config;
    wanted.grants_held = !enable;
    pending_releases_.insert(from_sfc);
    configure(wanted, from_sfc);
  }

  // Upstream enabled with every grant rejected: the upstream frame at the
  // PSync arrival, the largest issue lead and one burst profile, so a grant
  // of profile 0 with a start up to 32,769 words is LATE and any other is
  // BAD_PROFILE or BAD_FRAME. No SDU is asked for, and the lists are dropped
  // as the verdicts come.
  void reject_grants() {
    write(HBL_RESPONSE_TIME_OFFSET, 0);
    write(HBL_EQ_DELAY_OFFSET, 0);
    write(HBL_ISSUE_LEAD_OFFSET, HBL_ISSUE_LEAD_ISSUE_LEAD_MASK);
    write(HBL_PROFILE_COUNT_OFFSET, 1);
    write(HBL_US_CTRL_OFFSET, HBL_US_CTRL_ENABLE_MASK);
  }

  // a configuration with the given Port-IDs enabled in random entries, one
  // of them the OMCI port
  OnuConfig random_config(uint32_t onu_id, const std::vector<uint32_t>& port_ids) {
    OnuConfig wanted = config;
    wanted.onu_id = onu_id;
    wanted.onu_id_valid = true;
    std::vector<unsigned> free;
    for (unsigned p = 0; p < ports; ++p) free.push_back(p);
    for (size_t i = 0; i < port_ids.size() && !free.empty(); ++i) {
      const size_t pick = size_t(h.random_below(free.size()));
      PortEntry& entry = wanted.ports[free[pick]];
      free.erase(free.begin() + long(pick));
      entry.valid = true;
      entry.port_id = port_ids[i];
      entry.omci = i == 0;
    }
    return wanted;
  }

  // stimulus

  // one PHY frame carrying `frame`, with more symbol errors than the code
  // corrects in each of the `heavy` codewords and `light` in every other
  const TxFrame& send(const XgtcFrame& frame, const std::vector<unsigned>& heavy = {}, unsigned light = 0) {
    FrameSpec spec;
    spec.sfc = next_sfc++ & kFieldMask;
    spec.ponid = kPonid;
    for (unsigned cw = 0; light && cw < kCodewords; ++cw) {
      if (std::find(heavy.begin(), heavy.end(), cw) != heavy.end()) continue;
      auto errors = random_symbol_errors(line.rng(), cw, light);
      spec.errors.insert(spec.errors.end(), errors.begin(), errors.end());
    }
    for (unsigned cw : heavy) {
      auto errors = random_symbol_errors(line.rng(), cw, kRsT + 1 + unsigned(h.random_below(kRsT)));
      spec.errors.insert(spec.errors.end(), errors.begin(), errors.end());
    }
    const TxFrame& sent = add_xgtc_frame(line, spec, frame.bytes);
    sent_sfcs.push_back(spec.sfc);
    return sent;
  }

  // `count` distinct random codewords, codeword 0 (the HLend's) left out
  std::vector<unsigned> random_codewords(unsigned count) {
    std::vector<unsigned> picked;
    while (picked.size() < count) {
      const unsigned cw = 1 + unsigned(h.random_below(kCodewords - 1));
      bool seen = false;
      for (unsigned other : picked) seen = seen || other == cw;
      if (!seen) picked.push_back(cw);
    }
    return picked;
  }

  // a frame of idle XGEM frames and nothing else
  const TxFrame& send_quiet() { return send(build_frame(empty_spec())); }

  // a frame description of the build's mode and nothing in it
  XgtcFrameSpec empty_spec() const {
    XgtcFrameSpec spec;
    spec.xgspon = h.xgspon();
    return spec;
  }

  void start() { serdes.start(); }

  void run_to_word(uint64_t word) {
    const uint64_t now = serdes.words_since_start();
    if (word > now) h.run_line_cycles(word - now);
  }

  // runs until the whole frame is on the line, then `extra` line words more
  void run_past(const TxFrame& frame, uint64_t extra = 0) {
    run_to_word(serdes.word_of(frame.line_bit + kFrameBits - 1) + 1 + extra);
  }

  // runs into the middle of the frame, long after its header has been parsed
  void run_to_middle(const TxFrame& frame) { run_to_word(serdes.word_of(frame.line_bit + kFrameBits / 2)); }

  // SFC of the frame being received at the SerDes
  uint64_t line_sfc() const {
    const auto& frames = line.frames();
    const uint64_t bit = serdes.words_since_start() * uint64_t(h.width());
    uint64_t sfc = 0;
    for (const TxFrame& frame : frames) {
      if (frame.line_bit <= bit) sfc = frame.spec.sfc;
    }
    return sfc;
  }

  // PLOAM receive FIFO: reads and pops every message the design holds. Call
  // it while the line is in the payload of a frame, so that the pops fall
  // between the PLOAM messages of that frame and of the next.
  unsigned drain_ploams() {
    const uint32_t status = read(xgtc_reg(HBL_XGTC_PLOAM_RX_STATUS_OFFSET));
    const unsigned count = HBL_FIELD_GET(status, HBL_XGTC_PLOAM_RX_STATUS_COUNT);
    if (count > ploam_depth) h.fail("onu: PLOAM_RX_STATUS.count " + std::to_string(count));
    if (count == 0 && predictor.ploam_count() == 0) cover::hit("xgtc.ploam_rx_empty_read");
    const uint64_t sfc = line_sfc();
    for (unsigned m = 0; m < count; ++m) {
      std::array<uint32_t, 14> words{};
      for (unsigned k = 0; k < 14; ++k) words[k] = read(xgtc_reg(HBL_XGTC_PLOAM_RX_DATA_OFFSET(k)));
      write(xgtc_reg(HBL_XGTC_PLOAM_RX_POP_OFFSET), HBL_XGTC_PLOAM_RX_POP_POP_MASK);
      read_ploams_.push_back(words);
      ++pops_after_[sfc];
    }
    compare_ploams();
    return count;
  }

  // Fits a map to the stimulus rules of the prompt model: at most
  // max_grants bursts and alloc_queue allocations of this ONU (the others
  // moved to Alloc-ID 0x3FFF, which no entry holds), and the bursts of
  // profile 0 below the start that reject_grants() makes LATE, with room for
  // a pair delay up to delay_bound.
  void fit_bwmap(std::vector<Allocation>& bwmap) const {
    unsigned opened = 0, matched = 0;
    for (Allocation& a : bwmap) {
      if (alloc_lookup(config, a.alloc_id) < 0) continue;
      const bool opens = a.start_time != kStartTimeChain;
      if (matched + 1 > config.alloc_queue || (opens && opened + 1 > config.descriptor_fifo)) {
        a.alloc_id = 0x3FFF;
        continue;
      }
      ++matched;
      if (opens) ++opened;
    }
    const uint32_t unit = map_unit_words(h.xgspon());
    const uint32_t last = (kLateStartLimit - delay_bound) / unit;
    for (Allocation& a : bwmap) {
      if (!h.xgspon() || a.profile != 0 || a.start_time == kStartTimeChain) continue;
      if (unit * a.start_time + delay_bound > kLateStartLimit) a.start_time %= last + 1;
    }
  }

  // the end: a loss of signal after the last frame, the pipeline drained,
  // the stream, the PLOAM messages, the counters and the interrupt status
  // checked against the model
  void finish(bool drain = true) {
    serdes.add_loss(serdes.words_since_start(), UINT64_MAX / 2, Serdes::Loss::kSdLow);
    h.run_line_cycles(4000);
    phy.finish();
    collect();
    feed_stream(true);
    stream.finish();
    for (const std::string& error : stream.errors()) h.fail("onu: " + error);
    cover_port_counts();
    if (drain) {
      drain_ploams();
      if (!expected_ploams_.empty()) {
        h.fail("onu: " + std::to_string(expected_ploams_.size()) + " predicted PLOAM messages not in the FIFO");
      }
      if (!read_ploams_.empty()) {
        h.fail("onu: " + std::to_string(read_ploams_.size()) + " PLOAM messages read that the model never kept");
      }
    }
    grants.finish(held_grants);
    for (const std::string& error : grants.errors()) h.fail("onu: " + error);
    if (predictor.bwmap_stats().ambiguous_drops) {
      h.fail("onu: the stimulus let " + std::to_string(predictor.bwmap_stats().ambiguous_drops) +
             " bursts of one map be dropped while the PHY takes grants");
    }
    check_counters();
    check_irq();
  }

  // The downstream counters as the model's. No grant is ever issued, so of
  // the upstream counters only GRANTS_REJECTED moves, once for every
  // descriptor taken, and no T-CONT loses a burst.
  void check_counters() {
    write(xgtc_reg(HBL_XGTC_SNAPSHOT_OFFSET), HBL_XGTC_SNAPSHOT_TAKE_MASK);
    const EventCounts totals = port_totals(predictor.totals(), stream.port_counts());
    std::vector<uint64_t> expected;
    for (uint64_t value : counter_registers(totals)) expected.push_back(value);
    expected.push_back(grants.taken_since_reset());
    expected.resize(HBL_XGTC_COUNTERS, 0);
    expected[(HBL_XGTC_SN_PAIRS_USED_OFFSET - HBL_XGTC_FRAMES_ACCEPTED_OFFSET) / 4] = predictor.totals().sn_pair_used;
    static const char* const names[HBL_XGTC_COUNTERS] = {
        "FRAMES_ACCEPTED", "HLEND_CORRECTED", "HLEND_FAILS",    "ALLOC_CORRECTED",   "ALLOC_FAILS",
        "ALLOC_MATCHED",   "CHAIN_ORPHANS",   "FWI",            "BURSTS_DROPPED",    "ALLOCS_DROPPED",
        "PLOAM_RECEIVED",  "PLOAM_ERRORED",   "PLOAM_DROPPED",  "XGEM_DELIVERED",    "XGEM_ERRORED",
        "XGEM_IDLE",       "XGEM_OTHER_PORT", "XGEM_HDR_CORRECTED", "XGEM_LOSS_HEC", "XGEM_LOSS_ERRORED",
        "XGEM_LOSS_PLI",   "GRANTS_REJECTED", "PACKETS_BUILT",  "BURSTS_SENT",       "BURSTS_UNDERRUN",
        "BURSTS_ABANDONED", "LENGTH_MISMATCHES", "BUDGET_CUTS", "PLOAM_SENT",        "PLOAM_DEFAULT_SENT",
        "SN_PAIRS_USED"};
    for (unsigned i = 0; i < expected.size(); ++i) {
      const uint32_t value = read(xgtc_reg(HBL_XGTC_FRAMES_ACCEPTED_OFFSET + 4 * i));
      if (value != uint32_t(expected[i])) {
        h.fail(std::string("onu: counter ") + names[i] + " reads " + std::to_string(value) + ", model " +
               std::to_string(expected[i]));
      }
    }
    static const char* const decrypt_names[kDecryptCounters] = {
        "XGEM_DECRYPTED0", "XGEM_DECRYPTED1", "XGEM_DECRYPTED2", "XGEM_DECRYPTED3",
        "XGEM_DROP_KEY_RESERVED", "XGEM_DROP_KEY_INVALID", "XGEM_DROP_KEY_TYPE"};
    const auto decrypt = decrypt_registers(totals);
    for (unsigned i = 0; i < kDecryptCounters; ++i) {
      const uint32_t value = read(xgtc_reg(kDecryptCounterOffsets[i]));
      if (value != uint32_t(decrypt[i])) {
        h.fail(std::string("onu: counter ") + decrypt_names[i] + " reads " + std::to_string(value) + ", model " +
               std::to_string(decrypt[i]));
      }
    }
    for (unsigned a = 0; a < alloc_ids; ++a) {
      const uint32_t value = read(xgtc_reg(HBL_XGTC_TCONT_LOST_OFFSET(a)));
      if (value != 0) h.fail("onu: TCONT_LOST" + std::to_string(a) + " reads " + std::to_string(value) + ", model 0");
    }
  }

  void check_irq() {
    const uint32_t status = read(xgtc_reg(HBL_XGTC_IRQ_STATUS_OFFSET)) & kIrqMask;
    const uint32_t expected = irq_bits(port_totals(predictor.totals(), stream.port_counts())) |
                              uint32_t(grants.taken_since_reset() > 0) << HBL_XGTC_IRQ_GRANT_REJECTED_SHIFT |
                              uint32_t(refused_since_reset() > 0) << HBL_XGTC_IRQ_PLOAM_TX_REFUSED_SHIFT;
    if (status != expected) h.fail("onu: IRQ_STATUS " + hex(status) + ", model " + hex(expected));
  }

  void report(const std::string& what) {
    const EventCounts& t = predictor.totals();
    std::printf("%s: %zu frames sent, %llu predicted, %llu XGEM frames checked, %llu PLOAM messages read\n",
                what.c_str(), sent_sfcs.size(), static_cast<unsigned long long>(frames_predicted),
                static_cast<unsigned long long>(stream.frames_checked()),
                static_cast<unsigned long long>(ploams_read));
    std::printf("%s: %s\n", what.c_str(), t.describe().c_str());
    const BwmapStats& b = predictor.bwmap_stats();
    std::printf("%s: %llu descriptors taken and checked, %llu delayed, %llu past the frame, %llu saturated, "
                "%llu chained, %llu holding a pair, %llu pair commits, %llu refused\n",
                what.c_str(), static_cast<unsigned long long>(grants.checked()),
                static_cast<unsigned long long>(b.delayed), static_cast<unsigned long long>(b.past_frame),
                static_cast<unsigned long long>(b.saturated), static_cast<unsigned long long>(b.chained),
                static_cast<unsigned long long>(b.held), static_cast<unsigned long long>(predictor.commits()),
                static_cast<unsigned long long>(predictor.commits_refused()));
    if (b.start_saturated) std::printf("%s: %llu starts saturated\n", what.c_str(), static_cast<unsigned long long>(b.start_saturated));
  }

  Harness& h;
  LineStream line;
  Serdes serdes;
  Predictor phy;
  OnuConfig config;  // as last written to the design
  OnuPredictor predictor;
  XgemStreamChecker stream;
  GrantChecker grants;
  std::function<void(const LineOutputs&)> on_outputs;
  // each predicted descriptor, as soon as its burst closes
  std::function<void(const BwmapGrant&)> on_grant;
  unsigned strobe_phase = 0;
  size_t held_grants = 0;  // descriptors that stay in the FIFO at the end
  unsigned ports = 0;
  unsigned ploam_depth = 0;
  unsigned alloc_ids = 0;
  unsigned max_allocs = 0;
  uint64_t next_sfc = 0;
  std::vector<uint64_t> sent_sfcs;
  std::vector<FramePrediction> predictions;
  uint64_t frames_predicted = 0;
  uint64_t ploams_read = 0;
  bool keep_predictions = false;
  // the largest pair delay a burst can take, for fit_bwmap
  uint32_t delay_bound = 0;
  uint32_t staged_delay = 0;  // SN_DELAY as last written
  // results of the commits, in order, as the model applies them
  std::vector<bool> commit_results;
  // the ONU's key slots over line cycles, as the commits reached them
  KeySlotHistory key_slots;
  struct KeyChange {
    unsigned slot;
    uint64_t cycle;  // the slot holds the new contents from the edge ending it
  };
  std::vector<KeyChange> key_changes;
  uint64_t key_commits = 0;
  // every packet as it left the port
  std::function<void(const std::vector<XgemStreamBeat>&)> on_packet;
  // Packets of the frame that a line reset cut, which the model never
  // predicts, the last one without TLAST when the reset cut it. Without
  // keep_cut_packets they fail the run.
  bool keep_cut_packets = false;
  std::vector<std::vector<XgemStreamBeat>> cut_packets;

 private:
  static constexpr uint64_t kNoFrame = UINT64_MAX;

  // register writes and PLOAM pops that take effect before frame `sfc`
  void apply_pending(uint64_t sfc) {
    for (auto it = pending_configs_.begin(); it != pending_configs_.end() && it->first <= sfc;) {
      const std::vector<PortEntry> kept_ports = it->second.ports;
      predictor.config().onu_id = it->second.onu_id;
      predictor.config().onu_id_valid = it->second.onu_id_valid;
      predictor.config().ports = kept_ports;
      predictor.config().allocs = it->second.allocs;
      predictor.config().fec_on = it->second.fec_on;
      predictor.config().grants_held = it->second.grants_held;
      it = pending_configs_.erase(it);
    }
    for (auto it = pending_releases_.begin(); it != pending_releases_.end() && *it <= sfc;) {
      predictor.release_grants();
      it = pending_releases_.erase(it);
    }
    for (auto it = pending_commits_.begin(); it != pending_commits_.end() && it->first <= sfc;) {
      const PendingCommit& commit = it->second;
      if (commit.accepted) {
        predictor.load_pair(commit.message, commit.delay);
      } else {
        commit_results.push_back(predictor.commit_pair(commit.message, commit.delay));
        if (!commit_results.back()) ++refused_;
      }
      it = pending_commits_.erase(it);
    }
    for (auto it = pops_after_.begin(); it != pops_after_.end() && it->first < sfc;) {
      for (unsigned i = 0; i < it->second; ++i) predictor.ploam_pop();
      it = pops_after_.erase(it);
    }
  }

  // The map of the frame at the front of the PHY model's codewords, taken
  // as its codewords arrive, so that each descriptor is predicted once the
  // codeword that closes its burst is in, before the design can take it. A
  // codeword's bytes and marks are fixed when it is pushed, and a later
  // truncation only ends the frame after it.
  void predict_head() {
    const auto& codewords = phy.codewords();
    if (codewords.empty()) return;
    const PredictedCodeword& front = codewords.front();
    if (front.cw_index != 0) return;
    const uint64_t key = front.frame_seq << 8 | (front.segment & 0xFF);
    if (key != head_frame_) {
      if (head_open_) throw std::logic_error("onu: a new frame before the one whose map was taken ended");
      head_frame_ = key;
      head_taking_ = true;
      head_partial_ = DeliveredFrame();
      head_partial_.sfc = front.sfc;
    }
    if (!head_taking_) return;
    const size_t before = head_partial_.uncorrectable.size();
    for (size_t i = before; i < codewords.size(); ++i) {
      const PredictedCodeword& codeword = codewords[i];
      if (codeword.frame_seq != front.frame_seq || codeword.segment != front.segment || codeword.cw_index != i) break;
      head_partial_.bytes.insert(head_partial_.bytes.end(), codeword.delivered.begin(), codeword.delivered.end());
      head_partial_.uncorrectable.push_back(codeword.rs.uncorrectable);
    }
    if (head_partial_.uncorrectable.size() == before) return;
    if (!head_open_) {
      apply_pending(head_partial_.sfc);
      if (!predictor.map_start(head_partial_, head_)) {
        head_taking_ = false;
        return;
      }
      head_open_ = true;
      head_emitted_ = 0;
    }
    predictor.map_take(head_partial_, head_);
    emit_grants(head_, head_emitted_);
    if (!predictor.map_active()) head_taking_ = false;
  }

  // grants of a prediction from `emitted` on, to the scoreboard and the hook
  void emit_grants(const FramePrediction& prediction, size_t& emitted) {
    for (; emitted < prediction.grants.size(); ++emitted) {
      grants.expect(prediction.grants[emitted]);
      if (on_grant) on_grant(prediction.grants[emitted]);
    }
  }

  // frames the PHY model has finished, through the framing sublayer model
  void collect() {
    for (const DeliveredFrame& delivered : take_frames(phy.codewords())) {
      FramePrediction prediction;
      size_t emitted = 0;
      if (head_open_) {
        if (head_.sfc != delivered.sfc) throw std::logic_error("onu: frame finished is not the one whose map was taken");
        prediction = std::move(head_);
        emitted = head_emitted_;
        head_open_ = false;
        head_taking_ = false;
        predictor.frame_rest(delivered, prediction);
      } else {
        head_taking_ = false;
        apply_pending(delivered.sfc);
        prediction = predictor.frame(delivered);
      }
      emit_grants(prediction, emitted);
      cover::onu_frame(delivered, prediction, predictor.config(), predictor.ploam_count());
      cover_frames(prediction);
      ++frames_predicted;
      stream.expect(prediction);
      predicted_sfcs_.insert(prediction.sfc);
      for (const PloamRx& message : prediction.ploams) {
        if (message.kept) expected_ploams_.push_back(message.window_words());
      }
      if (keep_predictions) predictions.push_back(std::move(prediction));
    }
    feed_stream(false);
    compare_ploams();
  }

  // A packet waits here until the frame it came in is predicted, as an
  // XGTC frame of minimum XGEM frames leaves more packets than the
  // scoreboard holds. Beats keep their port cycle for the stage's checks.
  void take_beat(const XgemStreamBeat& beat) {
    packet_.push_back(beat);
    if (!beat.last) return;
    cover_packet(packet_);
    if (on_packet) on_packet(packet_);
    packets_.push_back(std::move(packet_));
    packet_.clear();
    feed_stream(false);
  }

  // at a line reset, the packets of frames not predicted and the packet the
  // reset cut
  void take_cut_packets() {
    for (auto it = packets_.begin(); it != packets_.end();) {
      if (predicted_sfcs_.count(decode_user(it->front().user).sfc)) {
        ++it;
        continue;
      }
      if (!keep_cut_packets) break;
      cut_packets.push_back(std::move(*it));
      it = packets_.erase(it);
    }
    if (packet_.empty()) return;
    if (!keep_cut_packets) h.fail("onu: a packet at the port was cut by the line reset");
    cut_packets.push_back(std::move(packet_));
    packet_.clear();
  }

  // packets go to the scoreboard once their frame is predicted, and all of
  // them at the end
  void feed_stream(bool all) {
    while (!packets_.empty()) {
      const uint64_t sfc = decode_user(packets_.front().front().user).sfc;
      if (!all && predicted_sfcs_.count(sfc) == 0) break;
      for (const XgemStreamBeat& beat : packets_.front()) {
        stream.beat(beat.data, beat.keep, beat.last, decode_user(beat.user), beat.cycle);
      }
      packets_.pop_front();
    }
  }

  // the contents of a slot once the commits written have reached it
  KeySlot newest_slot(unsigned slot) const {
    for (auto it = pending_keys_.rbegin(); it != pending_keys_.rend(); ++it) {
      if (it->slot == slot) return it->contents;
    }
    return key_slots.latest()[slot];
  }

  // A change seen by the watcher is the oldest commit of that slot not yet
  // seen. Contents equal to the model's are those of a line reset.
  void slot_seen(unsigned slot, bool valid, const aes::Key& key) {
    // the watcher sees the change one edge after the edge that made it
    const uint64_t cycle = h.line_cycle() - 1;
    KeySlot seen;
    seen.valid = valid;
    seen.key = key;
    for (auto it = pending_keys_.begin(); it != pending_keys_.end(); ++it) {
      if (it->slot != slot) continue;
      if (!(it->contents == seen)) break;
      key_slots.commit(cycle, slot, it->contents.valid, it->contents.key);
      key_changes.push_back({slot, cycle});
      pending_keys_.erase(it);
      return;
    }
    if (key_slots.latest()[slot] == seen) return;
    h.fail("onu: key slot " + std::to_string(slot) + " changed in line cycle " + std::to_string(cycle) +
           " to valid " + std::to_string(valid) + " key " + aes::to_hex(key) + ", which no commit wrote");
  }

  // Cover points of the stage: the key index and key type of every frame
  // that reaches it, the slots used and the drops, and the blocks started
  // at the port. A delivered packet with key index 1 or 2 was decrypted.
  void cover_frames(const FramePrediction& prediction) {
    static const char* const types[] = {"none", "unicast", "broadcast", "reserved"};
    for (const XgemRx& xgem : prediction.xgem) {
      const unsigned index = xgem.header.key_index & 3;
      const unsigned type = xgem.key_type & 3;
      cover::hit("xgtc.key_index_" + std::to_string(index) + "_type_" + types[type]);
      if (index != 1 && index != 2) continue;
      if (type == kKeyNone) cover::hit("xgtc.drop_key_type_none");
      if (type != kKeyReserved) continue;
      bool single = false;
      for (const PortEntry& entry : predictor.config().ports) {
        single = single || (entry.valid && entry.port_id == xgem.header.port_id && entry.key_type == kKeyReserved);
      }
      cover::hit(single ? "xgtc.drop_key_type_reserved" : "xgtc.drop_key_type_or");
    }
  }

  void cover_packet(const std::vector<XgemStreamBeat>& packet) {
    const unsigned index = decode_user(packet.front().user).key_index;
    if (index != 1 && index != 2) return;
    const unsigned lanes = unsigned(h.width() / 8);
    const uint32_t full = (1u << lanes) - 1;
    for (size_t b = 0; b < packet.size(); ++b) {
      const uint32_t keep = packet[b].keep & full;
      if (keep == 0) {
        cover::hit("xgtc.decrypt_keep0_beat");
      } else if (b * lanes % aes::kBlockBytes == 0) {
        cover::hit("xgtc.block_start_w" + std::to_string(h.width()) + (keep == full ? "_full" : "_partial"));
      }
    }
  }

  void cover_port_counts() {
    const EventCounts& port = stream.port_counts();
    for (unsigned slot = 0; slot < kKeySlots; ++slot) {
      if (port.frame_decrypted[slot]) cover::hit("xgtc.decrypt_slot_" + std::to_string(slot), port.frame_decrypted[slot]);
    }
    if (port.drop_key_reserved) cover::hit("xgtc.drop_key_reserved", port.drop_key_reserved);
    if (port.drop_key_invalid) cover::hit("xgtc.drop_key_invalid", port.drop_key_invalid);
  }

  void compare_ploams() {
    while (!read_ploams_.empty() && !expected_ploams_.empty()) {
      const auto seen = read_ploams_.front();
      const auto want = expected_ploams_.front();
      read_ploams_.pop_front();
      expected_ploams_.pop_front();
      if (seen != want && ploam_faults_++ < 5) {
        std::string text = "onu: PLOAM message " + std::to_string(ploams_read) + " reads";
        for (uint32_t word : seen) text += " " + hex(word);
        text += ", model";
        for (uint32_t word : want) text += " " + hex(word);
        h.fail(text);
      }
      ++ploams_read;
    }
    if (read_ploams_.size() > 64) h.fatal("onu: PLOAM messages read that the model never kept");
  }

  size_t codewords_seen_ = 0;
  uint64_t head_frame_ = kNoFrame;  // frame at the front of the codewords
  bool head_taking_ = false;        // its map is still being taken
  bool head_open_ = false;          // its map was started, its prediction is in head_
  DeliveredFrame head_partial_;
  FramePrediction head_;
  size_t head_emitted_ = 0;
  std::vector<XgemStreamBeat> packet_;
  std::deque<std::vector<XgemStreamBeat>> packets_;
  std::set<uint64_t> predicted_sfcs_;
  struct PendingKey {
    unsigned slot;
    KeySlot contents;
  };
  std::deque<PendingKey> pending_keys_;
  aes::Key staged_key_{};
  std::map<uint64_t, OnuConfig> pending_configs_;
  struct PendingCommit {
    PloamMessage message;
    uint32_t delay;
    bool accepted;
  };
  std::multimap<uint64_t, PendingCommit> pending_commits_;
  uint64_t refused_ = 0;
  std::set<uint64_t> pending_releases_;
  std::map<uint64_t, unsigned> pops_after_;
  std::deque<std::array<uint32_t, 14>> read_ploams_;
  std::deque<std::array<uint32_t, 14>> expected_ploams_;
  unsigned ploam_faults_ = 0;
};

}  // namespace onu

#endif
