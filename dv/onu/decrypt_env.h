#ifndef HBL_DV_ONU_DECRYPT_ENV_H
#define HBL_DV_ONU_DECRYPT_ENV_H

#include <algorithm>
#include <map>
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
  explicit DecryptEnv(Harness& h) : h(h), bench(h, unsigned(h.random_below(unsigned(h.width())))) {
    bench.on_packet = [this](const std::vector<XgemStreamBeat>& packet) { take_packet(packet); };
    bench.next_sfc = h.random() & (kFieldMask >> 1);
  }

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
  // uncorrectable marks frames errored and keeps the delineation.
  std::vector<unsigned> heavy_inside(const XgtcFrameSpec& spec, unsigned count) {
    const XgtcFrame frame = build_frame(spec);
    std::vector<unsigned> inside;
    for (const PlacedXgem& placed : frame.xgem) {
      if (placed.filler) continue;
      const uint32_t first = placed.offset + kXgemHeaderBytes;
      const uint32_t end = first + uint32_t(placed.sdu.size());
      const unsigned cw = (first + kRsK - 1) / kRsK;
      if ((cw + 1) * kRsK <= end) inside.push_back(cw);
    }
    std::vector<unsigned> picked;
    while (picked.size() < count && !inside.empty()) {
      const size_t pick = size_t(h.random_below(inside.size()));
      picked.push_back(inside[pick]);
      inside.erase(inside.begin() + long(pick));
    }
    return picked;
  }

  // the slot a frame of this port and key index takes at the ONU
  unsigned slot_of(uint32_t port_id, unsigned key_index) const { return key_slot(onu_type(port_id), key_index); }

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

 private:
  void take_packet(const std::vector<XgemStreamBeat>& packet) {
    PortPacket seen;
    seen.first = packet.front().cycle;
    seen.last = packet.back().cycle;
    seen.user = decode_user(packet.back().user);
    seen.bytes = packet_bytes(packet, h.width());
    errored_seen += seen.user.errored;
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
