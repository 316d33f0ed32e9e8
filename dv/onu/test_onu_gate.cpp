#include <algorithm>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "decrypt_env.h"
#include "onu_us_env.h"

namespace {

using namespace onu;

XgemSpec xgem_frame(Harness& h, uint32_t port_id, unsigned key_index, uint32_t size) {
  XgemSpec xgem;
  xgem.header.port_id = port_id;
  xgem.header.key_index = key_index & 3;
  xgem.header.options = uint32_t(h.random_below(1u << 18));
  xgem.header.lf = h.random_below(2);
  xgem.sdu.resize(size);
  for (uint8_t& byte : xgem.sdu) byte = uint8_t(h.random());
  return xgem;
}

// Loads a random key into every slot of the OLT and the ONU before the line
// starts. A netlist has no watcher of the slots, so when no change was seen
// the model takes the keys from the current cycle once KEY_STATUS shows all
// four valid. Returns whether the watcher saw the commits.
bool load_keys(Harness& h, OnuBench& bench, OltKeys& olt) {
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    const aes::Key key = random_key(h);
    olt.set(slot, key);
    bench.commit_key(slot, true, key);
  }
  h.run_line_cycles(64);
  const uint32_t status = bench.read(xgtc_reg(HBL_XGTC_KEY_STATUS_OFFSET));
  if (status != (1u << kKeySlots) - 1) h.fail("onu_gate: KEY_STATUS reads " + hex(status) + " after four commits");
  if (!bench.key_changes.empty()) {
    bench.wait_keys();
    return true;
  }
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    bench.key_slots.commit(h.line_cycle(), slot, true, olt.slots[slot].key);
  }
  return false;
}

// StartTime of the first map unit at or after the word, which moves there
uint32_t start_at(uint32_t unit, uint32_t& cursor) {
  const uint32_t start = (cursor + unit - 1) / unit;
  cursor = start * unit;
  return start;
}

}  // namespace

// Traffic both ways in a few frames, short enough for a netlist. Each frame
// carries XGEM frames of the enabled ports, encrypted on each of the four
// key slots and in clear, and of other ports, beside a map of one to three
// bursts of two T-CONTs. Every XGEM frame for the ONU must reach the stream
// once with the plaintext the OLT encrypted, as the model predicts, every
// descriptor, verdict, request, packet and burst bit must be the model's,
// and every SDU of a sent burst must be rebuilt by the OLT receiver.
HBL_TEST(onu_gate_traffic) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 4));
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  SduSourceOptions options;
  options.width = unsigned(h.width());
  options.seed = h.random();
  options.tconts[0].max_size = 64;
  options.tconts[0].port_ids = distinct(h, 2, 0xFFFF);
  options.tconts[1].max_size = 1500;
  options.tconts[1].port_ids = distinct(h, 1, 0xFFFF);

  OnuUsEnv env(bench, options);
  const uint32_t onu_id = uint32_t(h.random_below(kOnuIdBroadcast));
  const std::vector<uint32_t> port_ids = distinct(h, 3, 0xFFFF);
  const std::vector<uint32_t> other_ports = distinct(h, 2, 0xFFFF, port_ids);

  // a unicast port (the OMCI one), a broadcast port and one with no key type
  const unsigned key_types[] = {kKeyUnicast, kKeyBroadcast, kKeyNone};
  OnuConfig wanted = bench.random_config(onu_id, port_ids);
  OltKeys olt;
  for (unsigned i = 0; i < port_ids.size(); ++i) {
    for (PortEntry& entry : wanted.ports) {
      if (entry.valid && entry.port_id == port_ids[i]) entry.key_type = key_types[i];
    }
    olt.port_key_type[port_ids[i]] = key_types[i];
  }
  bench.configure(wanted, 0);
  const bool watched = load_keys(h, bench, olt);
  const std::vector<uint32_t> alloc_ids = distinct(h, 2, 1u << 14);
  for (unsigned t = 0; t < 2; ++t) env.set_alloc_entry(t, alloc_ids[t], false);
  std::vector<UsProfile> profiles;
  for (unsigned p = 0; p < h.profiles(); ++p) profiles.push_back(onu_profile(h, unsigned(h.random_below(3))));
  env.set_profiles(profiles);
  env.set_fec(unsigned(h.random_below(16)));
  env.enable();

  // packets on the stream, whether or not the model has predicted them
  std::vector<std::pair<XgemUser, std::vector<uint8_t>>> packets;
  bench.on_packet = [&packets, &h](const std::vector<XgemStreamBeat>& packet) {
    packets.emplace_back(decode_user(packet.back().user), packet_bytes(packet, h.width()));
  };

  // Bursts are laid out in upstream words and start on the mode's unit,
  // with grants of up to 120 words.
  const uint32_t frame_words = env.frame_words();
  const uint32_t unit = map_unit_words(h.xgspon());
  bench.line.add_noise(uint64_t(h.width()) * 300 + h.random_below(64));
  bench.send_quiet();
  bench.send_quiet();
  uint64_t meant = 0;
  uint64_t meant_encrypted = 0;
  std::map<std::pair<uint64_t, uint32_t>, PlacedXgem> sent;
  size_t last_map = 0;
  for (unsigned f = 0; f < frame_count; ++f) {
    XgtcFrameSpec spec = bench.empty_spec();
    uint32_t cursor = 16 + uint32_t(h.random_below(frame_words / 32));
    const unsigned bursts = 1 + unsigned(h.random_below(3));
    for (unsigned b = 0; b < bursts; ++b) {
      const unsigned count = 1 + unsigned(h.random_below(2));
      const unsigned profile = unsigned(h.random_below(std::min(4u, h.profiles())));
      const uint32_t start = start_at(unit, cursor);
      uint32_t words = 2;
      for (unsigned k = 0; k < count; ++k) {
        Allocation allocation;
        allocation.alloc_id = alloc_ids[h.random_below(2)];
        allocation.start_time = k == 0 ? start : kStartTimeChain;
        allocation.grant_size = 1 + uint32_t(h.random_below(120 / unit));
        allocation.profile = profile;
        allocation.dbru = h.random_below(2) == 0;
        spec.bwmap.push_back(allocation);
        words += unit * allocation.grant_size;
      }
      cursor += words + (words + kUsCodewordWords - 1) / kUsCodewordWords * kUsParityWords + 60 +
                uint32_t(h.random_below(200));
    }

    // one frame on each key slot, a clear one of an encrypted port and one
    // of the port with no key type, then a few random ones, from empty to
    // long and shuffled. The empty one takes each slot in turn.
    auto size = [&h](bool empty) {
      return empty ? 0u : uint32_t(h.random_below(h.random_below(4) == 0 ? 2001 : 65));
    };
    for (unsigned slot = 0; slot < kKeySlots; ++slot) {
      spec.xgem.push_back(xgem_frame(h, port_ids[slot / 2], 1 + slot % 2, size(slot == f % kKeySlots)));
    }
    spec.xgem.push_back(xgem_frame(h, port_ids[h.random_below(2)], 0, size(false)));
    spec.xgem.push_back(xgem_frame(h, port_ids[2], 0, size(false)));
    const unsigned extra = 1 + unsigned(h.random_below(5));
    for (unsigned k = 0; k < extra; ++k) {
      if (h.random_below(3) == 0) {
        spec.xgem.push_back(xgem_frame(h, other_ports[h.random_below(other_ports.size())],
                                       unsigned(h.random_below(4)), size(false)));
        continue;
      }
      const unsigned port = unsigned(h.random_below(port_ids.size()));
      const unsigned index = key_types[port] == kKeyNone ? 0 : unsigned(h.random_below(3));
      spec.xgem.push_back(xgem_frame(h, port_ids[port], index, size(false)));
    }
    for (size_t i = spec.xgem.size(); i > 1; --i) std::swap(spec.xgem[i - 1], spec.xgem[h.random_below(i)]);

    spec.keys = &olt;
    spec.sfc = bench.next_sfc & kFieldMask;
    const XgtcFrame frame = build_frame(spec);
    for (const PlacedXgem& placed : frame.xgem) {
      if (placed.filler || std::find(port_ids.begin(), port_ids.end(), placed.header.port_id) == port_ids.end()) {
        continue;
      }
      sent[{spec.sfc, placed.offset / 4}] = placed;
      ++meant;
      meant_encrypted += placed.encrypted;
    }
    last_map = bench.line.frames().size();
    bench.send(frame);
  }

  env.start();
  bench.run_past(bench.line.frames()[last_map]);
  env.run_out();
  env.finish();
  bench.predict_now();
  bench.stream.finish();
  for (const std::string& error : bench.stream.errors()) h.fail("onu_gate: " + error);
  env.report("onu_gate_traffic");
  bench.report("onu_gate_traffic");

  if (packets.size() != meant || bench.stream.frames_checked() != meant) {
    h.fail("onu_gate: " + std::to_string(packets.size()) + " XGEM frames on the stream, " +
           std::to_string(bench.stream.frames_checked()) + " checked against the model, " + std::to_string(meant) +
           " sent to the ONU's ports");
  }

  // payloads against the plaintext sent
  uint64_t decrypted = 0;
  unsigned faults = 0;
  for (const auto& packet : packets) {
    const auto found = sent.find({packet.first.sfc, packet.first.hdr_word});
    if (found == sent.end()) {
      if (faults++ < 5) h.fail("onu_gate: a packet of no frame sent: " + packet.first.describe());
      continue;
    }
    if (packet.second != found->second.sdu) {
      if (faults++ < 5) h.fail("onu_gate: the payload of " + packet.first.describe() + " is not the plaintext sent");
      continue;
    }
    decrypted += found->second.encrypted;
  }
  const auto& outcomes = bench.stream.outcomes();
  auto outcome = [&outcomes](KeyOutcome kind) {
    const auto found = outcomes.find(kind);
    return found == outcomes.end() ? uint64_t(0) : found->second;
  };
  if (decrypted != meant_encrypted || outcome(KeyOutcome::kDecrypted) != meant_encrypted ||
      outcome(KeyOutcome::kClear) != meant - meant_encrypted) {
    h.fail("onu_gate: " + std::to_string(decrypted) + " frames delivered decrypted to their plaintext and " +
           std::to_string(outcome(KeyOutcome::kDecrypted)) + " by the model, " + std::to_string(meant_encrypted) +
           " sent encrypted");
  }
  const EventCounts& port = bench.stream.port_counts();
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    expect_at_least(h, "onu_gate", "frames decrypted with slot " + std::to_string(slot), port.frame_decrypted[slot],
                    frame_count);
  }
  const OnuUsStats& stats = env.stats();
  expect_at_least(h, "onu_gate", "sent bursts", stats.sent, frame_count);
  expect_at_least(h, "onu_gate", "rebuilt SDUs", stats.sdus, frame_count);
  std::printf("onu_gate_traffic: %llu XGEM frames delivered, %llu of them decrypted, keys %s\n",
              static_cast<unsigned long long>(packets.size()), static_cast<unsigned long long>(decrypted),
              watched ? "seen by the slot watcher" : "taken from KEY_STATUS");
}
