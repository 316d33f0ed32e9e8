#ifndef HBL_DV_ONU_DECRYPT_ENV_H
#define HBL_DV_ONU_DECRYPT_ENV_H

#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "onu_bench.h"

namespace onu {

inline aes::Key random_key(Harness& h) {
  aes::Key key;
  for (uint8_t& byte : key) byte = uint8_t(h.random());
  return key;
}

// the kept bytes of a packet, in order
inline std::vector<uint8_t> packet_bytes(const std::vector<XgemStreamBeat>& packet, int width) {
  const unsigned lanes = unsigned(width / 8);
  std::vector<uint8_t> bytes;
  for (const XgemStreamBeat& beat : packet) {
    for (unsigned lane = 0; lane < lanes; ++lane) {
      if (beat.keep >> (lanes - 1 - lane) & 1) bytes.push_back(uint8_t(beat.data >> (width - 8 - 8 * int(lane))));
    }
  }
  return bytes;
}

// The testbench's taps of the receiver's payload input (point 0), the
// stage's input (1) and the port (2) call this at every beat. Only one
// bench sets it at a time.
extern std::function<void(unsigned point, bool first, bool last, uint32_t keep, uint32_t word, uint32_t sfc_low)>
    xgem_tap;

constexpr uint64_t kStreamLatency = 22;  // receiver input to the port

// Latency of every beat from the taps. At the stage every beat must leave
// the port exactly kDecryptLatency cycles after it entered, with the same
// TKEEP and TLAST. From the receiver, a beat leaves kStreamLatency cycles
// after the payload beat that brought in its last word, or, when the port
// carries another beat then (the W = 64 output queue), in the first cycle
// after that in which the port is free. Frames at the stage that never
// reach the port are the stage's drops.
class StreamLatency {
 public:
  explicit StreamLatency(int width) : bytes_(unsigned(width / 8)) {}

  void take(unsigned point, bool first, bool last, uint32_t keep, uint32_t word, uint32_t sfc_low, uint64_t cycle) {
    if (point == 0) {
      take_payload(first, keep, word, sfc_low, cycle);
      return;
    }
    std::vector<TapBeat>& open = point == 1 ? stage_open_ : port_open_;
    open.push_back({cycle, keep, last, word, sfc_low});
    if (point == 2) port_busy_.insert(cycle);
    if (!last) return;
    if (point == 1) {
      stage_[{sfc_low, word}] = std::move(open);
    } else {
      port_.push_back(std::move(open));
    }
    open.clear();
  }

  // A line reset: beats cut by it are forgotten, and frames in the stage
  // then are lost rather than dropped.
  void line_reset(uint64_t cycle) {
    lost_at_reset += !stage_open_.empty();
    stage_open_.clear();
    port_open_.clear();
    payload_ = nullptr;
    resets_.push_back(cycle);
  }

  // Runs the checks once the stream is idle. Returns the failures.
  std::vector<std::string> check() {
    std::vector<std::string> errors;
    auto fail = [&errors](const std::string& what) {
      if (errors.size() < 10) errors.push_back("latency: " + what);
    };
    std::set<std::pair<uint32_t, uint32_t>> used;
    for (const std::vector<TapBeat>& packet : port_) {
      const std::pair<uint32_t, uint32_t> key{packet.front().sfc_low, packet.front().word};
      const std::string at = "packet of hdr_word " + std::to_string(key.second) + " sfc low " + hex(key.first);
      const auto found = stage_.find(key);
      if (found == stage_.end()) {
        fail(at + " at the port was never at the stage's input");
        continue;
      }
      used.insert(key);
      const std::vector<TapBeat>& entered = found->second;
      if (entered.size() != packet.size()) {
        fail(at + ": " + std::to_string(entered.size()) + " beats in, " + std::to_string(packet.size()) + " out");
        continue;
      }
      for (size_t b = 0; b < packet.size(); ++b) {
        const int64_t stage = int64_t(packet[b].cycle) - int64_t(entered[b].cycle);
        if (stage != int64_t(kDecryptLatency) || packet[b].keep != entered[b].keep || packet[b].last != entered[b].last) {
          fail(at + ", beat " + std::to_string(b) + ": " + std::to_string(stage) + " cycles in the stage, TKEEP " +
               hex(entered[b].keep) + " in and " + hex(packet[b].keep) + " out");
        }
        ++stage_beats;
        const std::string beat = at + ", beat " + std::to_string(b);
        payload_latency(packet[b], b, beat, fail);
      }
    }
    for (const auto& entry : stage_) {
      if (used.count(entry.first)) continue;
      const uint64_t leaves = entry.second.back().cycle + kDecryptLatency;
      bool lost = false;
      for (uint64_t reset : resets_) lost = lost || (leaves >= reset && entry.second.front().cycle <= reset + 2);
      if (lost) {
        ++lost_at_reset;
      } else {
        ++dropped;
      }
    }
    return errors;
  }

  // beats of a packet whose last beat has not yet entered the stage
  size_t entering() const { return stage_open_.size(); }

  // port cycles of the last beats, for the counters of a snapshot
  std::vector<uint64_t> port_ends() const {
    std::vector<uint64_t> out;
    for (const std::vector<TapBeat>& packet : port_) out.push_back(packet.back().cycle);
    return out;
  }

  // cycles in which each dropped frame's last beat would have left the port
  std::vector<uint64_t> drop_ends() const {
    std::set<std::pair<uint32_t, uint32_t>> seen;
    for (const std::vector<TapBeat>& packet : port_) seen.insert({packet.front().sfc_low, packet.front().word});
    std::vector<uint64_t> out;
    for (const auto& entry : stage_) {
      if (!seen.count(entry.first)) out.push_back(entry.second.back().cycle + kDecryptLatency);
    }
    return out;
  }

  std::string describe() const {
    return std::to_string(stage_beats) + " beats " + std::to_string(kDecryptLatency) + " cycles in the stage, " +
           std::to_string(on_time) + " beats " + std::to_string(kStreamLatency) + " cycles from the receiver, " +
           std::to_string(queued) + " queued up to " + std::to_string(longest_wait) + " cycles more, " +
           std::to_string(dropped) + " frames dropped at the stage, " + std::to_string(lost_at_reset) +
           " lost at a line reset";
  }

  uint64_t stage_beats = 0;
  uint64_t on_time = 0;
  uint64_t queued = 0;
  uint64_t longest_wait = 0;
  uint64_t dropped = 0;
  uint64_t lost_at_reset = 0;

 private:
  struct TapBeat {
    uint64_t cycle;
    uint32_t keep;
    bool last;
    uint32_t word;  // start_word at the receiver, hdr_word at the stage and port
    uint32_t sfc_low;
  };
  static constexpr uint64_t kNotSeen = UINT64_MAX;
  static constexpr uint32_t kFrameWords = 1u << 16;

  // the cycle in which each word of the XGTC frame came in
  void take_payload(bool first, uint32_t keep, uint32_t word, uint32_t sfc_low, uint64_t cycle) {
    if (first) {
      payload_ = &payload_words_[sfc_low];
      payload_->assign(kFrameWords, kNotSeen);
      next_word_ = word;
    }
    if (!payload_) return;
    for (uint32_t lanes = keep; lanes; lanes &= lanes - 1) {
      if (next_word_ < kFrameWords) (*payload_)[next_word_] = cycle;
      ++next_word_;
    }
  }

  template <typename Fail>
  void payload_latency(const TapBeat& beat, size_t index, const std::string& at, Fail& fail) {
    unsigned kept = 0;
    for (uint32_t bits = beat.keep; bits; bits &= bits - 1) ++kept;
    if (kept == 0) return;
    const auto frame = payload_words_.find(beat.sfc_low);
    if (frame == payload_words_.end()) {
      fail(at + ": its XGTC frame never reached the receiver");
      return;
    }
    uint64_t latest = 0;
    for (unsigned j = 0; j < kept; ++j) {
      const uint32_t word = beat.word + 2 + uint32_t((index * bytes_ + j) / 4);
      const uint64_t cycle = word < kFrameWords ? frame->second[word] : kNotSeen;
      if (cycle == kNotSeen) {
        fail(at + ": word " + std::to_string(word) + " never reached the receiver");
        return;
      }
      latest = std::max(latest, cycle);
    }
    const int64_t latency = int64_t(beat.cycle) - int64_t(latest);
    if (latency == int64_t(kStreamLatency)) {
      ++on_time;
    } else if (latency > int64_t(kStreamLatency) && busy_until(latest + kStreamLatency, beat.cycle)) {
      ++queued;
      longest_wait = std::max(longest_wait, uint64_t(latency) - kStreamLatency);
    } else {
      fail(at + ": " + std::to_string(latency) + " cycles after its last word reached the receiver");
    }
  }

  // the port carried another beat in every cycle from `first` up to `end`
  bool busy_until(uint64_t first, uint64_t end) const {
    for (uint64_t cycle = first; cycle < end; ++cycle) {
      if (!port_busy_.count(cycle)) return false;
    }
    return true;
  }

  unsigned bytes_;
  std::map<uint32_t, std::vector<uint64_t>> payload_words_;
  std::vector<uint64_t>* payload_ = nullptr;
  uint32_t next_word_ = 0;
  std::vector<TapBeat> stage_open_, port_open_;
  std::map<std::pair<uint32_t, uint32_t>, std::vector<TapBeat>> stage_;
  std::vector<std::vector<TapBeat>> port_;
  std::set<uint64_t> port_busy_;
  std::vector<uint64_t> resets_;
};

// A packet as it left the port, with its first and last cycles there.
struct PortPacket {
  uint64_t first = 0, last = 0;
  XgemUser user;  // of the last beat
  std::vector<uint8_t> bytes;
};

// The subsystem bench with the OLT's keys, the key types of the Port-ID
// table, the XGEM frames sent by SFC and hdr_word, and the packets seen at
// the port. Every frame is built with the OLT's keys as they stand when it
// is sent.
class DecryptEnv {
 public:
  explicit DecryptEnv(Harness& h)
      : h(h), bench(h, unsigned(h.random_below(unsigned(h.width())))), latency(h.width()) {
    bench.on_packet = [this](const std::vector<XgemStreamBeat>& packet) { take_packet(packet); };
    bench.next_sfc = h.random() & (kFieldMask >> 1);
    xgem_tap = [this](unsigned point, bool first, bool last, uint32_t keep, uint32_t word, uint32_t sfc_low) {
      latency.take(point, first, last, keep, word, sfc_low, this->h.line_cycle());
    };
  }

  ~DecryptEnv() { xgem_tap = nullptr; }
  DecryptEnv(const DecryptEnv&) = delete;
  DecryptEnv& operator=(const DecryptEnv&) = delete;

  // Port-ID entries in random table indices, key types included; one
  // Port-ID may take several entries. The OLT takes the ONU's key type of
  // each port unless told otherwise.
  void configure(const std::vector<PortEntry>& entries) {
    OnuConfig wanted = bench.config;
    wanted.onu_id = onu_id;
    wanted.onu_id_valid = true;
    std::vector<unsigned> free;
    for (unsigned p = 0; p < bench.ports; ++p) free.push_back(p);
    for (const PortEntry& entry : entries) {
      if (free.empty()) h.fatal("onu: more entries than the table holds");
      const size_t pick = size_t(h.random_below(free.size()));
      wanted.ports[free[pick]] = entry;
      free.erase(free.begin() + long(pick));
    }
    bench.configure(wanted, 0);
    onu_types.clear();
    for (const PortEntry& entry : wanted.ports) {
      if (entry.valid) onu_types[entry.port_id] |= entry.key_type & 3;
    }
    for (const auto& port : onu_types) {
      if (!olt.port_key_type.count(port.first)) olt.port_key_type[port.first] = port.second;
    }
  }

  static PortEntry entry(uint32_t port_id, unsigned key_type, bool omci = false) {
    PortEntry e;
    e.valid = true;
    e.port_id = port_id;
    e.omci = omci;
    e.key_type = key_type;
    return e;
  }

  // distinct Port-IDs, none of them the idle one
  std::vector<uint32_t> port_ids(unsigned count) {
    std::vector<uint32_t> ids;
    while (ids.size() < count) {
      const uint32_t id = uint32_t(h.random_below(0xFFFF));
      if (std::find(ids.begin(), ids.end(), id) == ids.end()) ids.push_back(id);
    }
    return ids;
  }

  // the same key in the OLT and in the ONU's slot
  void load_key(unsigned slot, const aes::Key& key) {
    olt.set(slot, key);
    bench.commit_key(slot, true, key);
    bench.wait_keys();
  }

  unsigned onu_type(uint32_t port_id) const {
    const auto found = onu_types.find(port_id);
    return found == onu_types.end() ? kKeyNone : found->second;
  }

  XgemSpec xgem(uint32_t port_id, unsigned key_index, uint32_t length) {
    XgemSpec x;
    x.header.port_id = port_id;
    x.header.key_index = key_index & 3;
    x.header.options = uint32_t(h.random_below(1u << 18));
    x.header.lf = h.random_below(2);
    x.sdu.resize(length);
    for (uint8_t& byte : x.sdu) byte = uint8_t(h.random());
    return x;
  }

  // an XGTC frame of the build's mode with no header structures
  XgtcFrameSpec empty_spec() {
    XgtcFrameSpec spec = bench.empty_spec();
    spec.trailer = uint32_t(h.random());
    return spec;
  }

  // bytes left for XGEM frames in a frame with no header structures
  uint32_t payload_bytes() const { return payload_end_bytes(h.xgspon()) - header_bytes(0, 0); }

  // Builds the frame encrypted with the OLT's keys for the SFC it is sent
  // with, and sends it.
  const TxFrame& send(XgtcFrameSpec spec, const std::vector<unsigned>& heavy = {}) {
    spec.keys = &olt;
    spec.sfc = bench.next_sfc & kFieldMask;
    XgtcFrame frame = build_frame(spec);
    for (const PlacedXgem& placed : frame.xgem) {
      if (placed.filler) continue;
      sent[{spec.sfc, placed.offset / 4}] = placed;
      encrypted += placed.encrypted;
    }
    built.push_back(frame);
    return bench.send(frame, heavy);
  }

  // the line bit of byte `offset` of a sent XGTC frame
  static uint64_t line_bit_of(const TxFrame& frame, uint32_t offset) {
    return frame.line_bit + kPsbdBits + uint64_t(offset / kRsK) * kCodewordBits + uint64_t(offset % kRsK) * 8;
  }

  // runs until the line carries byte `offset` of the frame
  void run_to_byte(const TxFrame& frame, uint32_t offset) {
    bench.run_to_word(bench.serdes.word_of(line_bit_of(frame, offset)));
  }

  const PlacedXgem* sent_frame(uint64_t sfc, uint32_t hdr_word) const {
    const auto found = sent.find({sfc, hdr_word});
    return found == sent.end() ? nullptr : &found->second;
  }

  // Codewords, `count` of them, that lie wholly inside the payload of
  // random long frames of the spec as it will be placed, so that making them
  // uncorrectable marks frames errored and keeps the delineation. The first
  // falls in a frame that the stage will decrypt and the second in one that
  // it will drop, where the spec has such frames.
  std::vector<unsigned> heavy_inside(const XgtcFrameSpec& spec, unsigned count) {
    const XgtcFrame frame = build_frame(spec);
    std::vector<std::pair<unsigned, KeyOutcome>> inside;
    for (const PlacedXgem& placed : frame.xgem) {
      if (placed.filler) continue;
      const uint32_t first = placed.offset + kXgemHeaderBytes;
      const uint32_t end = first + uint32_t(placed.sdu.size());
      const unsigned cw = (first + kRsK - 1) / kRsK;
      if ((cw + 1) * kRsK > end) continue;
      const bool enabled = onu_types.count(placed.header.port_id) != 0;
      const KeyDecision decision =
          key_decision(placed.header.key_index, onu_type(placed.header.port_id), bench.key_slots.latest());
      inside.push_back({cw, enabled ? decision.outcome : KeyOutcome::kClear});
    }
    std::vector<unsigned> picked;
    auto pick = [&](bool (*wanted)(KeyOutcome)) {
      std::vector<size_t> choices;
      for (size_t i = 0; i < inside.size(); ++i) {
        if (wanted(inside[i].second)) choices.push_back(i);
      }
      if (choices.empty() || picked.size() >= count) return;
      const size_t chosen = choices[size_t(h.random_below(choices.size()))];
      picked.push_back(inside[chosen].first);
      inside.erase(inside.begin() + long(chosen));
    };
    pick([](KeyOutcome outcome) { return outcome == KeyOutcome::kDecrypted; });
    pick([](KeyOutcome outcome) { return outcome != KeyOutcome::kDecrypted && outcome != KeyOutcome::kClear; });
    while (picked.size() < count && !inside.empty()) pick([](KeyOutcome) { return true; });
    return picked;
  }

  // the slot a frame of this port and key index takes at the ONU
  unsigned slot_of(uint32_t port_id, unsigned key_index) const { return key_slot(onu_type(port_id), key_index); }

  // A line reset, asserted now, in the design and the models. Packets of
  // the frame it cuts are kept in cut_packets.
  void line_reset() {
    if (latency.entering()) cover::hit("xgtc.decrypt_reset_in_stage");
    h.set_line_reset(true);
    latency.line_reset(h.line_cycle());
    bench.keep_cut_packets = true;
    bench.line_reset_models();
  }

  uint64_t outcome(KeyOutcome kind) const {
    const auto& outcomes = bench.stream.outcomes();
    const auto found = outcomes.find(kind);
    return found == outcomes.end() ? 0 : found->second;
  }

  uint64_t drops() const {
    return outcome(KeyOutcome::kDropReserved) + outcome(KeyOutcome::kDropType) + outcome(KeyOutcome::kDropInvalid);
  }

  // The latency checks and the frames the stage dropped, then the counts of
  // the run. Call after bench.finish().
  void report(const std::string& what) {
    for (const std::string& error : latency.check()) h.fail("onu: " + error);
    if (latency.dropped != drops()) {
      h.fail("onu: " + std::to_string(latency.dropped) + " frames at the stage left no packet, the model drops " +
             std::to_string(drops()));
    }
    const EventCounts& port = bench.stream.port_counts();
    std::printf("%s: %llu in clear, %llu decrypted (slots %llu %llu %llu %llu), dropped for key index 3 %llu, "
                "key type %llu, slot not valid %llu\n",
                what.c_str(), static_cast<unsigned long long>(outcome(KeyOutcome::kClear)),
                static_cast<unsigned long long>(outcome(KeyOutcome::kDecrypted)),
                static_cast<unsigned long long>(port.frame_decrypted[0]),
                static_cast<unsigned long long>(port.frame_decrypted[1]),
                static_cast<unsigned long long>(port.frame_decrypted[2]),
                static_cast<unsigned long long>(port.frame_decrypted[3]),
                static_cast<unsigned long long>(outcome(KeyOutcome::kDropReserved)),
                static_cast<unsigned long long>(outcome(KeyOutcome::kDropType)),
                static_cast<unsigned long long>(outcome(KeyOutcome::kDropInvalid)));
    std::printf("%s: %zu packets at the port, %llu errored (%llu decrypted), %llu of PLI 0, %llu truncated ending "
                "in an empty beat, %llu decrypted with SFC bit 50 set, %llu decrypted with SFC below 16\n",
                what.c_str(), packets.size(), static_cast<unsigned long long>(errored_seen),
                static_cast<unsigned long long>(errored_decrypted), static_cast<unsigned long long>(empty_packets),
                static_cast<unsigned long long>(empty_ends), static_cast<unsigned long long>(decrypted_sfc_high),
                static_cast<unsigned long long>(decrypted_sfc_low));
    std::printf("%s: %s\n", what.c_str(), latency.describe().c_str());
    bench.report(what);
  }

  Harness& h;
  OnuBench bench;
  OltKeys olt;
  uint32_t onu_id = 1;
  std::map<uint32_t, unsigned> onu_types;  // OR of the entries' key types
  std::map<std::pair<uint64_t, uint32_t>, PlacedXgem> sent;
  std::vector<XgtcFrame> built;
  uint64_t encrypted = 0;
  std::vector<PortPacket> packets;
  uint64_t errored_seen = 0;
  uint64_t errored_decrypted = 0;   // errored packets of key index 1 or 2
  uint64_t empty_packets = 0;       // PLI-0 frames
  uint64_t empty_ends = 0;          // truncated frames whose last beat keeps no byte
  uint64_t decrypted_sfc_high = 0;  // decrypted in XGTC frames with SFC bit 50 set
  uint64_t decrypted_sfc_low = 0;   // and with SFC below 16, after the wraparound
  StreamLatency latency;

 private:
  void take_packet(const std::vector<XgemStreamBeat>& packet) {
    PortPacket seen;
    seen.first = packet.front().cycle;
    seen.last = packet.back().cycle;
    seen.user = decode_user(packet.back().user);
    seen.bytes = packet_bytes(packet, h.width());
    errored_seen += seen.user.errored;
    const bool encrypted = seen.user.key_index == 1 || seen.user.key_index == 2;
    errored_decrypted += seen.user.errored && encrypted;
    const PlacedXgem* placed = sent_frame(seen.user.sfc, seen.user.hdr_word);
    if (placed && placed->sdu.empty()) {
      ++empty_packets;
    } else if (packet.back().keep == 0) {
      ++empty_ends;
      if (encrypted) cover::hit("xgtc.decrypt_truncated_keep0");
    }
    decrypted_sfc_high += encrypted && (seen.user.sfc >> 50 & 1);
    decrypted_sfc_low += encrypted && seen.user.sfc < 16;
    packets.push_back(std::move(seen));
  }
};

// The stage's latency as the key choice shows it. A frame whose first beat
// left the port in cycle p took the slot as it stood in cycle p - L, so a
// frame on the old key of a change in cycle c bounds L from below by p - c,
// and one on the new key from above by p - c - 1. A collision is a frame
// whose first beat entered the stage in the change's own cycle.
struct LatencyProbe {
  int64_t low = INT64_MIN;
  int64_t high = INT64_MAX;
  unsigned old_at_change = 0;  // first beat in the change's cycle, on the old key
  unsigned new_after = 0;      // first beat in the next cycle, on the new key
  unsigned frames = 0;

  void measure(const DecryptEnv& env) {
    for (const PortPacket& packet : env.packets) {
      const unsigned index = packet.user.key_index;
      if ((index != 1 && index != 2) || packet.bytes.empty()) continue;
      const PlacedXgem* placed = env.sent_frame(packet.user.sfc, packet.user.hdr_word);
      if (!placed || packet.bytes.size() > placed->sent.size()) continue;
      const unsigned slot = env.slot_of(packet.user.port_id, index);
      const std::vector<uint8_t> received(placed->sent.begin(), placed->sent.begin() + long(packet.bytes.size()));
      for (const OnuBench::KeyChange& change : env.bench.key_changes) {
        if (change.slot != slot) continue;
        const int64_t distance = int64_t(packet.first) - int64_t(change.cycle);
        if (distance < int64_t(kDecryptLatency) - 4 || distance > int64_t(kDecryptLatency) + 4) continue;
        const KeySlot before = env.bench.key_slots.at(change.cycle)[slot];
        const KeySlot after = env.bench.key_slots.at(change.cycle + 1)[slot];
        if (!before.valid || !after.valid) continue;
        const bool old_key =
            aes::xgem_crypt(before.key, packet.user.sfc, packet.user.hdr_word, received) == packet.bytes;
        const bool new_key =
            aes::xgem_crypt(after.key, packet.user.sfc, packet.user.hdr_word, received) == packet.bytes;
        if (old_key == new_key) continue;
        ++frames;
        if (old_key) {
          low = std::max(low, distance);
          old_at_change += distance == int64_t(kDecryptLatency);
        } else {
          high = std::min(high, distance - 1);
          new_after += distance == int64_t(kDecryptLatency) + 1;
        }
      }
    }
  }

  bool pinned() const { return old_at_change > 0 && new_after > 0; }

  std::string describe() const {
    auto bound = [](int64_t value) { return value == INT64_MIN || value == INT64_MAX ? std::string("?") : std::to_string(value); };
    return "stage latency from " + bound(low) + " to " + bound(high) + " cycles over " + std::to_string(frames) +
           " frames at key changes, " + std::to_string(old_at_change) + " first beats in a change's cycle, " +
           std::to_string(new_after) + " in the cycle after";
  }
};

// Commits alternating keys to `slot` at varied times while small frames of
// that slot run, until one change has fallen in the cycle of a first beat
// at the stage and another in the cycle before one, or `tries` commits have
// been made. The frames were encrypted with `key`, so the first commit
// changes it.
inline void sweep_commits(DecryptEnv& env, LatencyProbe& probe, unsigned slot, const aes::Key& key, unsigned tries) {
  Harness& h = env.h;
  const aes::Key other = random_key(h);
  for (unsigned t = 0; t < tries; ++t) {
    h.run_pclk_cycles(h.random_below(6));
    h.run_line_cycles(h.random_below(7));
    env.bench.commit_key(slot, true, t % 2 == 0 ? other : key);
    env.bench.wait_keys();
    h.run_line_cycles(2 * kDecryptLatency + 8);
    probe = LatencyProbe();
    probe.measure(env);
    if (probe.pinned()) break;
  }
}

}  // namespace onu

#endif
