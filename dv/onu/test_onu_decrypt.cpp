#include <algorithm>
#include <array>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "decrypt_env.h"

namespace onu {
std::function<void(unsigned slot, bool valid, const aes::Key& key)> key_slot_watch;
std::function<void(unsigned point, bool first, bool last, uint32_t keep, uint32_t word, uint32_t sfc_low)> xgem_tap;
}

extern "C" void hbl_xgem_tap(int point, int first, int last, int keep, int word, int sfc_low) {
  if (!onu::xgem_tap) return;
  onu::xgem_tap(unsigned(point), first != 0, last != 0, uint32_t(keep), uint32_t(word), uint32_t(sfc_low));
}

// Called by the key-slot watcher of tb_onu. Word 0 holds key bits 127:96,
// which are key bytes 0 to 3.
extern "C" void hbl_key_slot_changed(int slot, int valid, int word0, int word1, int word2, int word3) {
  if (!onu::key_slot_watch) return;
  const uint32_t words[4] = {uint32_t(word0), uint32_t(word1), uint32_t(word2), uint32_t(word3)};
  hbl_model::aes::Key key{};
  for (unsigned k = 0; k < key.size(); ++k) key[k] = uint8_t(words[k / 4] >> (24 - 8 * (k % 4)));
  onu::key_slot_watch(unsigned(slot), valid != 0, key);
}

namespace {

using namespace onu;

void expect_at_least(Harness& h, const std::string& what, uint64_t seen, uint64_t least) {
  if (seen < least) {
    h.fail("onu: stimulus gave " + std::to_string(seen) + " " + what + ", expected at least " + std::to_string(least));
  }
}

uint64_t outcome(const DecryptEnv& env, KeyOutcome kind) {
  const auto& outcomes = env.bench.stream.outcomes();
  const auto found = outcomes.find(kind);
  return found == outcomes.end() ? 0 : found->second;
}

uint64_t drops(const DecryptEnv& env) {
  return outcome(env, KeyOutcome::kDropReserved) + outcome(env, KeyOutcome::kDropType) +
         outcome(env, KeyOutcome::kDropInvalid);
}

// a unicast and a broadcast port with all four slots loaded
std::vector<uint32_t> two_encrypted_ports(DecryptEnv& env) {
  const std::vector<uint32_t> ids = env.port_ids(2);
  env.configure({DecryptEnv::entry(ids[0], kKeyUnicast, true), DecryptEnv::entry(ids[1], kKeyBroadcast)});
  for (unsigned slot = 0; slot < kKeySlots; ++slot) env.load_key(slot, random_key(env.h));
  return ids;
}

// XGEM frames of `port_ids` with key index 1 or 2 from `position` up to
// `end` bytes, lengths from `length`, the last one placed to end exactly at
// `end` when `fill` is set
void add_frames(DecryptEnv& env, XgtcFrameSpec& spec, uint32_t& space, const std::vector<uint32_t>& port_ids,
                const std::function<uint32_t()>& length) {
  const uint32_t align = xgem_align_bytes(env.h.xgspon());
  for (;;) {
    uint32_t pli = length();
    uint32_t size = xgem_size(pli, env.h.xgspon());
    if (size > space) {
      if (space < kXgemHeaderBytes + align) break;
      pli = space - kXgemHeaderBytes;
      size = space;
    }
    if (space - size == 4) continue;
    spec.xgem.push_back(env.xgem(port_ids[env.h.random_below(port_ids.size())], 1 + unsigned(env.h.random_below(2)), pli));
    space -= size;
  }
  if (space == 4) spec.remainder = 4;
}

void lock(DecryptEnv& env) {
  env.bench.line.add_noise(uint64_t(env.h.width()) * 400 + env.h.random_below(64));
  env.bench.send_quiet();
}

}  // namespace

// Back-to-back XGEM frames of 0 to 4 payload bytes, with a few of 16 and 17,
// over whole frames, every one encrypted and none lost. While they run, a
// key is committed again and again at varied times until one change falls
// in the cycle of a first beat at the stage and another in the cycle before
// one, which pins the stage's latency, as the key each frame took shows it,
// to the specified 12 cycles. The taps time every beat as well (see
// DecryptEnv::report). The decrypted packets go to
// decrypt_line_rate_frames.txt for the independent check.
HBL_TEST(onu_decrypt_line_rate) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 3));
  DecryptEnv env(h);
  env.bench.stream.set_dump("decrypt_line_rate_frames.txt");
  const std::vector<uint32_t> ids = env.port_ids(4);
  env.configure({DecryptEnv::entry(ids[0], kKeyUnicast), DecryptEnv::entry(ids[1], kKeyUnicast),
                 DecryptEnv::entry(ids[2], kKeyBroadcast), DecryptEnv::entry(ids[3], kKeyBroadcast)});
  std::array<aes::Key, kKeySlots> keys;
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    keys[slot] = random_key(h);
    env.load_key(slot, keys[slot]);
  }

  lock(env);
  uint64_t listed = 0;
  for (unsigned i = 0; i < frame_count; ++i) {
    XgtcFrameSpec spec = env.empty_spec();
    uint32_t space = env.payload_bytes();
    while (space >= (h.xgspon() ? 16u : 20u)) {
      const uint32_t length = h.random_below(40) == 0 ? 16 + uint32_t(h.random_below(2)) : uint32_t(h.random_below(5));
      if (xgem_size(length, h.xgspon()) > space) break;
      // half of them on slot 0, whose key the sweep changes
      const bool slot0 = h.random_below(2) == 0;
      const uint32_t port = slot0 ? ids[h.random_below(2)] : ids[h.random_below(ids.size())];
      const unsigned index = slot0 ? 1 : 1 + unsigned(h.random_below(2));
      spec.xgem.push_back(env.xgem(port, index, length));
      space -= xgem_size(length, h.xgspon());
    }
    if (space == 4) spec.remainder = 4;
    listed += spec.xgem.size();
    env.send(spec);
  }

  env.bench.start();
  const auto& frames = env.bench.line.frames();
  env.run_to_byte(frames[frames.size() - 2], 2000);
  LatencyProbe probe;
  sweep_commits(env, probe, 0, keys[0], 100);
  env.bench.run_past(frames.back());
  env.bench.finish();
  probe = LatencyProbe();
  probe.measure(env);

  if (env.encrypted != listed) h.fail("onu: " + std::to_string(env.encrypted) + " of " + std::to_string(listed) + " frames encrypted");
  if (env.bench.stream.frames_checked() != listed || env.packets.size() != listed) {
    h.fail("onu: " + std::to_string(env.packets.size()) + " XGEM frames at the port, " + std::to_string(listed) + " sent");
  }
  if (outcome(env, KeyOutcome::kDecrypted) != listed || drops(env) != 0) {
    h.fail("onu: the model decrypts " + std::to_string(outcome(env, KeyOutcome::kDecrypted)) + " and drops " +
           std::to_string(drops(env)) + " of " + std::to_string(listed) + " frames");
  }
  if (!probe.pinned()) h.fail("onu: no key change fell at a first beat and the cycle before one: " + probe.describe());
  if (probe.low != int64_t(kDecryptLatency) || probe.high != int64_t(kDecryptLatency)) {
    h.fail("onu: " + probe.describe() + ", specified " + std::to_string(kDecryptLatency));
  }
  if (probe.old_at_change) cover::hit("xgtc.key_commit_at_first_beat", probe.old_at_change);
  std::printf("onu_decrypt_line_rate: %s after %llu commits\n", probe.describe().c_str(),
              static_cast<unsigned long long>(env.bench.key_commits));
  env.report("onu_decrypt_line_rate");
  expect_at_least(h, "beats timed from the receiver", env.latency.on_time + env.latency.queued, listed - env.empty_packets);
}

// Encrypted frames of PLI up to 16,383, and XGEM headers in the last full
// 16-byte blocks of the payload: a frame of 1 to 8 bytes whose header is
// in the block of the highest IFC that carries payload, one of 9 to 16
// bytes ending at the payload end, and a long frame whose last blocks are
// those of the payload end. The decrypted packets go to
// decrypt_long_frames.txt for the independent check.
HBL_TEST(onu_decrypt_long) {
  DecryptEnv env(h);
  env.bench.stream.set_dump("decrypt_long_frames.txt");
  const std::vector<uint32_t> ids = two_encrypted_ports(env);
  const bool xgspon = h.xgspon();
  const uint32_t end = payload_end_bytes(xgspon);
  const uint32_t top_ifc = (end / 4 - 3) / 4;

  lock(env);
  const std::vector<uint32_t> last_plis = {1 + uint32_t(h.random_below(8)), 9 + uint32_t(h.random_below(8)), 16000};
  std::vector<uint32_t> tail_words;
  for (uint32_t last_pli : last_plis) {
    XgtcFrameSpec spec = env.empty_spec();
    uint32_t position = header_bytes(0, 0);
    const uint32_t last_size = xgem_size(last_pli, xgspon);
    // long frames while the rest is more than the largest PLI, leaving a
    // filler of at least a header
    bool first = true;
    while (end - position - last_size > kMaxPli + kXgemHeaderBytes) {
      uint32_t pli = first ? kMaxPli : 16000 + uint32_t(h.random_below(kMaxPli - 16000 + 1));
      if (xgem_size(pli, xgspon) + kXgemHeaderBytes > end - position - last_size) pli = 16000;
      first = false;
      spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), pli));
      position += xgem_size(pli, xgspon);
    }
    // the filler, then the last frame at the end
    const uint32_t filler = end - position - last_size - kXgemHeaderBytes;
    spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), filler));
    spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), last_pli));
    tail_words.push_back((end - last_size) / 4);
    env.send(spec);
  }
  env.bench.send_quiet();

  env.bench.start();
  env.bench.run_past(env.bench.line.frames().back());
  env.bench.finish();

  // the layout as the stimulus meant it
  uint32_t longest = 0;
  for (const auto& placed : env.sent) longest = std::max(longest, uint32_t(placed.second.sdu.size()));
  if (longest != kMaxPli) h.fail("onu: the longest frame sent has PLI " + std::to_string(longest));
  if (tail_words[0] / 4 != top_ifc) {
    h.fail("onu: the last header is at IFC " + std::to_string(tail_words[0] / 4) + ", not " + std::to_string(top_ifc));
  }
  if (drops(env) != 0 || outcome(env, KeyOutcome::kDecrypted) != env.encrypted) {
    h.fail("onu: " + std::to_string(outcome(env, KeyOutcome::kDecrypted)) + " frames decrypted of " +
           std::to_string(env.encrypted) + " encrypted");
  }
  std::printf("onu_decrypt_long: highest IFC with payload %u, last headers at words %u %u %u\n", top_ifc, tail_words[0],
              tail_words[1], tail_words[2]);
  env.report("onu_decrypt_long");
}

// 200 random frames that reach the stage, mixing key indices 0 to 3, ports
// of every key type, a Port-ID in two entries of unicast and broadcast (key
// type 3) and one in two entries of none and unicast (unicast), a slot not
// valid, errored frames and SFCs with bit 50 set that run across the
// wraparound. The decrypted packets go to decrypt_frames.txt in the run's
// folder for the independent check.
HBL_TEST(onu_decrypt_random) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 200));
  const unsigned xgtc_frames = 4;
  DecryptEnv env(h);
  env.bench.stream.set_dump("decrypt_frames.txt");
  const std::vector<uint32_t> ids = env.port_ids(7);
  const std::vector<unsigned> types = {kKeyNone, kKeyUnicast, kKeyBroadcast, kKeyReserved, kKeyUnicast};
  std::vector<PortEntry> entries;
  for (size_t i = 0; i < types.size(); ++i) entries.push_back(DecryptEnv::entry(ids[i], types[i], i == 0));
  entries.push_back(DecryptEnv::entry(ids[5], kKeyUnicast));
  entries.push_back(DecryptEnv::entry(ids[5], kKeyBroadcast));
  entries.push_back(DecryptEnv::entry(ids[6], kKeyNone));
  entries.push_back(DecryptEnv::entry(ids[6], kKeyUnicast));
  // the OLT encrypts for ports the ONU drops too
  env.olt.port_key_type[ids[0]] = kKeyUnicast;
  env.olt.port_key_type[ids[3]] = kKeyBroadcast;
  env.olt.port_key_type[ids[5]] = kKeyUnicast;
  env.configure(entries);
  const unsigned missing = unsigned(h.random_below(kKeySlots));
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    const aes::Key key = random_key(h);
    if (slot == missing) {
      env.olt.set(slot, key);
    } else {
      env.load_key(slot, key);
    }
  }

  // the quiet frame takes 2^51 - 3, so the first two with frames have bit 50
  // set and the third wraps to 0
  env.bench.next_sfc = kFieldMask - 2;
  lock(env);
  std::vector<uint32_t> enabled(ids.begin(), ids.end());
  for (unsigned i = 0; i < xgtc_frames; ++i) {
    XgtcFrameSpec spec = env.empty_spec();
    uint32_t space = env.payload_bytes();
    const unsigned count = (frame_count + xgtc_frames - 1) / xgtc_frames;
    unsigned run = 0;
    for (unsigned k = 0; k < count + count / 8; ++k) {
      if (run == 0 && h.random_below(10) == 0) run = 3 + unsigned(h.random_below(10));
      uint32_t length = uint32_t(h.random_below(600));
      if (run > 0) {
        --run;
        length = uint32_t(h.random_below(5));
      }
      const uint32_t size = xgem_size(length, h.xgspon());
      if (size > space || space - size == 4) break;
      // an idle or other port now and then, which the receiver drops
      const unsigned kind = unsigned(h.random_below(16));
      const uint32_t port = kind == 0 ? kPortIdle : enabled[h.random_below(enabled.size())];
      spec.xgem.push_back(env.xgem(port, unsigned(h.random_below(4)), length));
      space -= size;
    }
    if (space == 4) spec.remainder = 4;
    env.send(spec, i % 2 == 1 ? env.heavy_inside(spec, 2) : std::vector<unsigned>{});
  }
  env.bench.send_quiet();

  env.bench.start();
  env.bench.run_past(env.bench.line.frames().back());
  env.bench.finish();

  const auto& sfcs = env.bench.sent_sfcs;
  bool high_bit = false, wrapped = false;
  for (size_t i = 1; i + 1 < sfcs.size(); ++i) {
    high_bit = high_bit || (sfcs[i] >> 50 & 1);
    wrapped = wrapped || (sfcs[i] == 0 && sfcs[i - 1] == kFieldMask);
  }
  if (!high_bit || !wrapped) h.fail("onu: the SFCs sent have no bit 50 or do not wrap");
  uint64_t decided = 0;
  for (const auto& entry : env.bench.stream.outcomes()) decided += entry.second;
  expect_at_least(h, "frames at the stage", decided, frame_count);
  expect_at_least(h, "frames decrypted", outcome(env, KeyOutcome::kDecrypted), frame_count / 8);
  expect_at_least(h, "frames in clear", outcome(env, KeyOutcome::kClear), 10);
  expect_at_least(h, "drops for key index 3", outcome(env, KeyOutcome::kDropReserved), 5);
  expect_at_least(h, "drops for the key type", outcome(env, KeyOutcome::kDropType), 5);
  expect_at_least(h, "drops for a slot not valid", outcome(env, KeyOutcome::kDropInvalid), 1);
  expect_at_least(h, "errored frames at the port", env.errored_seen, 1);
  expect_at_least(h, "errored frames decrypted", env.errored_decrypted, 1);
  expect_at_least(h, "frames decrypted with SFC bit 50 set", env.decrypted_sfc_high, 1);
  expect_at_least(h, "frames decrypted after the SFC wrapped", env.decrypted_sfc_low, 1);
  std::printf("onu_decrypt_random: slot %u not valid, %llu frames at the stage, dump in decrypt_frames.txt\n", missing,
              static_cast<unsigned long long>(decided));
  env.report("onu_decrypt_random");
}

// Commits and clears of every slot with frames in flight: long frames of
// slots 0, 3, 1 and 2 in turn, and in the middle of one frame of each slot
// a new key for slots 0 and 1 and a clear of slots 3 and 2. Every frame
// that had started keeps the key it took. Between frames, slots 3 and 2 get
// new keys and slot 1 is committed from the zeroed staging register (a
// valid key of 0). Then commits at varied times among small frames until
// one change falls in the cycle of a first beat at the stage, which must
// take the old key, and another in the cycle before one, whose frame takes
// the new key.
HBL_TEST(onu_decrypt_keys) {
  DecryptEnv env(h);
  const std::vector<uint32_t> ids = env.port_ids(2);
  env.configure({DecryptEnv::entry(ids[0], kKeyUnicast), DecryptEnv::entry(ids[1], kKeyBroadcast)});
  std::array<aes::Key, kKeySlots> keys;
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    keys[slot] = random_key(h);
    env.load_key(slot, keys[slot]);
  }
  const bool xgspon = h.xgspon();
  // the port and key index of each slot
  auto frame_of = [&](unsigned slot, uint32_t length) {
    return env.xgem(ids[slot / 2], 1 + slot % 2, length);
  };

  lock(env);
  // long frames of slots 0, 3, 1 and 2 in turn
  const std::array<unsigned, 4> order = {0, 3, 1, 2};
  XgtcFrameSpec spec = env.empty_spec();
  uint32_t space = env.payload_bytes();
  for (unsigned k = 0; space > xgem_size(12000, xgspon) + 16; ++k) {
    const uint32_t length = 8000 + uint32_t(h.random_below(4000));
    if (xgem_size(length, xgspon) + 16 > space) break;
    spec.xgem.push_back(frame_of(order[k % 4], length));
    space -= xgem_size(length, xgspon);
  }
  if (spec.xgem.size() < 8) h.fatal("onu: " + std::to_string(spec.xgem.size()) + " long frames, 8 needed");
  env.send(spec);
  const size_t long_index = env.bench.line.frames().size() - 1;
  const XgtcFrame long_built = env.built.back();

  // mixed frames of every slot, with the OLT on the new keys
  const aes::Key new_key0 = random_key(h);
  const aes::Key new_key2 = random_key(h);
  const aes::Key new_key3 = random_key(h);
  env.olt.set(0, new_key0);
  env.olt.set(1, aes::Key{});
  env.olt.set(2, new_key2);
  env.olt.set(3, new_key3);
  for (unsigned n = 0; n < 2; ++n) {
    spec = env.empty_spec();
    space = env.payload_bytes();
    for (;;) {
      // the frame of the sweep is mostly slot 0
      const unsigned slot = n == 1 && h.random_below(4) != 0 ? 0 : unsigned(h.random_below(kKeySlots));
      const uint32_t length = uint32_t(h.random_below(n == 0 ? 3000 : 9));
      if (xgem_size(length, xgspon) + 16 > space) break;
      spec.xgem.push_back(frame_of(slot, length));
      space -= xgem_size(length, xgspon);
    }
    env.send(spec);
  }
  env.bench.send_quiet();

  env.bench.start();
  const auto& frames = env.bench.line.frames();
  // one change in the middle of the second long frame of each slot
  auto middle_of = [&](size_t k) {
    const PlacedXgem& placed = long_built.xgem[k];
    return placed.offset + kXgemHeaderBytes + uint32_t(placed.sdu.size()) / 2;
  };
  std::vector<size_t> in_flight;
  for (unsigned k = 4; k < 8; ++k) {
    env.run_to_byte(frames[long_index], middle_of(k));
    const unsigned slot = order[k % 4];
    if (slot == 0 || slot == 1) {
      env.bench.commit_key(slot, true, random_key(h));
    } else {
      env.bench.clear_key(slot);
    }
    env.bench.wait_keys();
    in_flight.push_back(env.bench.key_changes.size() - 1);
  }
  env.bench.run_to_middle(frames[frames.size() - 3]);
  env.bench.commit_key(0, true, new_key0);
  env.bench.commit_key(2, true, new_key2);
  env.bench.commit_key(3, true, new_key3);
  env.bench.commit_key(1, true, aes::Key{}, false);
  env.bench.wait_keys();
  if (env.bench.read(xgtc_reg(HBL_XGTC_KEY_STATUS_OFFSET)) != env.bench.key_status()) {
    h.fail("onu: KEY_STATUS reads " + hex(env.bench.read(xgtc_reg(HBL_XGTC_KEY_STATUS_OFFSET))) + ", model " +
           hex(env.bench.key_status()));
  }
  const size_t fixed_changes = env.bench.key_changes.size();

  env.run_to_byte(frames[frames.size() - 2], 2000);
  LatencyProbe probe;
  sweep_commits(env, probe, 0, new_key0, 100);
  env.bench.run_past(frames.back());
  env.bench.finish();
  probe = LatencyProbe();
  probe.measure(env);

  // the frames in flight at the four changes kept their old keys
  for (size_t c : in_flight) {
    const OnuBench::KeyChange change = env.bench.key_changes[c];
    const KeySlot before = env.bench.key_slots.at(change.cycle)[change.slot];
    unsigned spanning = 0;
    for (const PortPacket& packet : env.packets) {
      const uint64_t first_stage = packet.first - kDecryptLatency;
      const uint64_t last_stage = packet.last - kDecryptLatency;
      if (first_stage > change.cycle || last_stage <= change.cycle) continue;
      if (env.slot_of(packet.user.port_id, packet.user.key_index) != change.slot) continue;
      const PlacedXgem* placed = env.sent_frame(packet.user.sfc, packet.user.hdr_word);
      ++spanning;
      if (!placed || aes::xgem_crypt(before.key, packet.user.sfc, packet.user.hdr_word, placed->sent) != packet.bytes) {
        h.fail("onu: the frame in flight at the change of slot " + std::to_string(change.slot) +
               " did not keep its key");
      }
    }
    if (spanning == 0) h.fail("onu: no frame of slot " + std::to_string(change.slot) + " was in flight at its change");
  }
  if (fixed_changes != 12) h.fail("onu: " + std::to_string(fixed_changes) + " key changes before the sweep, 12 meant");
  if (!probe.pinned()) h.fail("onu: no key change fell at a first beat and the cycle before one: " + probe.describe());
  if (probe.low != int64_t(kDecryptLatency) || probe.high != int64_t(kDecryptLatency)) {
    h.fail("onu: " + probe.describe() + ", specified " + std::to_string(kDecryptLatency));
  }
  if (probe.old_at_change) cover::hit("xgtc.key_commit_at_first_beat", probe.old_at_change);
  expect_at_least(h, "drops for a cleared slot", outcome(env, KeyOutcome::kDropInvalid), 2);
  expect_at_least(h, "frames on the zero key of slot 1", env.bench.stream.port_counts().frame_decrypted[1], 1);
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    expect_at_least(h, "frames decrypted with slot " + std::to_string(slot),
                    env.bench.stream.port_counts().frame_decrypted[slot], 2);
  }
  std::printf("onu_decrypt_keys: 4 changes with a frame in flight, %s after %llu commits\n", probe.describe().c_str(),
              static_cast<unsigned long long>(env.bench.key_commits));
  env.report("onu_decrypt_keys");
}

// Every drop cause among delivered, decrypted and errored frames: key index
// 3 on ports of every type, key type none, a single entry of type 3, a
// Port-ID in a unicast and a broadcast entry, and the two slots left not
// valid. XGEM_DELIVERED and XGEM_ERRORED must count exactly the packets that
// left the port, both at a snapshot in mid-traffic and at the end, and IRQ
// bit 18 is raised, drives the pin and is cleared.
HBL_TEST(onu_decrypt_drops) {
  DecryptEnv env(h);
  const std::vector<uint32_t> ids = env.port_ids(6);
  // none, unicast, broadcast, reserved, unicast with broadcast, none with broadcast
  env.configure({DecryptEnv::entry(ids[0], kKeyNone), DecryptEnv::entry(ids[1], kKeyUnicast, true),
                 DecryptEnv::entry(ids[2], kKeyBroadcast), DecryptEnv::entry(ids[3], kKeyReserved),
                 DecryptEnv::entry(ids[4], kKeyUnicast), DecryptEnv::entry(ids[4], kKeyBroadcast),
                 DecryptEnv::entry(ids[5], kKeyNone), DecryptEnv::entry(ids[5], kKeyBroadcast)});
  env.olt.port_key_type[ids[0]] = kKeyUnicast;
  env.olt.port_key_type[ids[3]] = kKeyUnicast;
  env.olt.port_key_type[ids[4]] = kKeyBroadcast;
  // slots 1 and 2 stay empty in the ONU
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    const aes::Key key = random_key(h);
    if (slot == 0 || slot == 3) {
      env.load_key(slot, key);
    } else {
      env.olt.set(slot, key);
    }
  }
  env.bench.write(xgtc_reg(HBL_XGTC_IRQ_ENABLE_OFFSET), 1u << kIrqKeyDropShift);

  lock(env);
  for (unsigned n = 0; n < 2; ++n) {
    XgtcFrameSpec spec = env.empty_spec();
    uint32_t space = env.payload_bytes();
    for (unsigned round = 0; round < 3; ++round) {
      for (uint32_t port : ids) {
        for (unsigned index = 0; index < 4; ++index) {
          const uint32_t length = uint32_t(h.random_below(1500));
          if (xgem_size(length, h.xgspon()) + 16 > space) continue;
          spec.xgem.push_back(env.xgem(port, index, length));
          space -= xgem_size(length, h.xgspon());
        }
      }
    }
    // shuffled, so each cause meets the others around it
    for (size_t i = spec.xgem.size(); i > 1; --i) std::swap(spec.xgem[i - 1], spec.xgem[h.random_below(i)]);
    env.send(spec, env.heavy_inside(spec, 3));
  }
  env.bench.send_quiet();

  env.bench.keep_predictions = true;
  env.bench.start();
  const auto& frames = env.bench.line.frames();

  // a snapshot in the payload of the second frame, checked once every packet is known
  env.bench.run_to_middle(frames[frames.size() - 2]);
  const uint64_t snapshot_start = h.line_cycle();
  env.bench.write(xgtc_reg(HBL_XGTC_SNAPSHOT_OFFSET), HBL_XGTC_SNAPSHOT_TAKE_MASK);
  const uint64_t snapshot_end = h.line_cycle();
  const uint32_t early_delivered = env.bench.read(xgtc_reg(HBL_XGTC_XGEM_DELIVERED_OFFSET));
  const uint32_t early_errored = env.bench.read(xgtc_reg(HBL_XGTC_XGEM_ERRORED_OFFSET));
  uint32_t early_dropped = 0;
  for (unsigned k = kFirstDropCounter; k < kDecryptCounters; ++k) {
    early_dropped += env.bench.read(xgtc_reg(kDecryptCounterOffsets[k]));
  }

  env.bench.run_past(frames.back());
  env.bench.finish();

  // Events up to 2 cycles either side of the write may fall on either side
  // of the snapshot, as the taps and the APB timing are a cycle apart.
  auto bounds = [&](const std::vector<uint64_t>& cycles, const std::string& name, uint32_t value) {
    uint64_t low = 0, high = 0;
    for (uint64_t cycle : cycles) {
      low += cycle + 2 < snapshot_start;
      high += cycle <= snapshot_end + 2;
    }
    if (value < low || value > high) {
      h.fail("onu: " + name + " reads " + std::to_string(value) + " in mid-traffic, the port gives " +
             std::to_string(low) + " to " + std::to_string(high));
    }
    return low;
  };
  std::vector<uint64_t> errored_ends;
  for (const PortPacket& packet : env.packets) {
    if (packet.user.errored) errored_ends.push_back(packet.last);
  }
  const uint64_t delivered_before = bounds(env.latency.port_ends(), "XGEM_DELIVERED", early_delivered);
  bounds(errored_ends, "XGEM_ERRORED", early_errored);
  const uint64_t dropped_before = bounds(env.latency.drop_ends(), "the sum of the drop counters", early_dropped);
  expect_at_least(h, "packets before the snapshot", delivered_before, 10);
  expect_at_least(h, "drops before the snapshot", dropped_before, 10);

  // the causes of the key-type drops, and the errored frames dropped
  unsigned type_none = 0, type_reserved = 0, type_or = 0, errored_dropped = 0;
  for (const FramePrediction& prediction : env.bench.predictions) {
    for (const XgemRx& xgem : prediction.xgem) {
      const KeyDecision decision = key_decision(xgem.header.key_index, xgem.key_type, env.bench.key_slots.latest());
      errored_dropped += decision.dropped() && xgem.errored;
      if (decision.outcome != KeyOutcome::kDropType) continue;
      if (xgem.key_type == kKeyNone) {
        ++type_none;
      } else if (xgem.header.port_id == ids[3]) {
        ++type_reserved;
      } else {
        ++type_or;
      }
    }
  }

  // AD-1: the delivered and errored counts are those of the port
  env.bench.write(xgtc_reg(HBL_XGTC_SNAPSHOT_OFFSET), HBL_XGTC_SNAPSHOT_TAKE_MASK);
  const uint32_t delivered = env.bench.read(xgtc_reg(HBL_XGTC_XGEM_DELIVERED_OFFSET));
  const uint32_t errored = env.bench.read(xgtc_reg(HBL_XGTC_XGEM_ERRORED_OFFSET));
  if (delivered != env.packets.size() || errored != env.errored_seen) {
    h.fail("onu: XGEM_DELIVERED " + std::to_string(delivered) + " and XGEM_ERRORED " + std::to_string(errored) +
           ", the port carried " + std::to_string(env.packets.size()) + " packets, " + std::to_string(env.errored_seen) +
           " errored");
  }
  uint64_t dropped = 0;
  for (unsigned k = kFirstDropCounter; k < kDecryptCounters; ++k) dropped += env.bench.read(xgtc_reg(kDecryptCounterOffsets[k]));
  if (dropped != drops(env)) h.fail("onu: the drop counters sum to " + std::to_string(dropped));

  // interrupt bit 18 and the pin, then cleared
  const uint32_t status = env.bench.read(xgtc_reg(HBL_XGTC_IRQ_STATUS_OFFSET));
  if (!(status >> kIrqKeyDropShift & 1)) h.fail("onu: IRQ_STATUS " + hex(status) + " without XGEM_KEY_DROP");
  h.run_pclk_cycles(8);
  if (!h.irq()) h.fail("onu: irq low with XGEM_KEY_DROP raised and enabled");
  env.bench.write(xgtc_reg(HBL_XGTC_IRQ_STATUS_OFFSET), 1u << kIrqKeyDropShift);
  h.run_pclk_cycles(8);
  const uint32_t cleared = env.bench.read(xgtc_reg(HBL_XGTC_IRQ_STATUS_OFFSET));
  if (cleared >> kIrqKeyDropShift & 1) h.fail("onu: XGEM_KEY_DROP still set after it was cleared");
  if (h.irq()) h.fail("onu: irq high after XGEM_KEY_DROP was cleared");

  expect_at_least(h, "drops for key index 3", outcome(env, KeyOutcome::kDropReserved), 6);
  expect_at_least(h, "drops for the key type", outcome(env, KeyOutcome::kDropType), 12);
  expect_at_least(h, "drops for a slot not valid", outcome(env, KeyOutcome::kDropInvalid), 4);
  expect_at_least(h, "frames decrypted", outcome(env, KeyOutcome::kDecrypted), 6);
  expect_at_least(h, "errored frames at the port", env.errored_seen, 1);
  expect_at_least(h, "errored frames decrypted", env.errored_decrypted, 1);
  expect_at_least(h, "errored frames dropped", errored_dropped, 1);
  expect_at_least(h, "drops for key type none", type_none, 2);
  expect_at_least(h, "drops for key type reserved", type_reserved, 2);
  expect_at_least(h, "drops for a unicast and a broadcast entry", type_or, 2);
  std::printf("onu_decrypt_drops: key-type drops %u none, %u reserved, %u unicast with broadcast, %u errored frames "
              "dropped; snapshot in mid-traffic XGEM_DELIVERED %u, XGEM_ERRORED %u, drops %u\n",
              type_none, type_reserved, type_or, errored_dropped, early_delivered, early_errored, early_dropped);
  env.report("onu_decrypt_drops");
}

// Encrypted frames of every PLI modulo 16 and of PLI 0, then a loss of
// signal in the payload of a long encrypted frame, which ends it truncated,
// and a second one on the codeword boundary just after the header of an
// encrypted frame. Every byte that TKEEP does not keep must be zero (AD-2).
HBL_TEST(onu_decrypt_pli) {
  DecryptEnv env(h);
  const std::vector<uint32_t> ids = two_encrypted_ports(env);
  const bool xgspon = h.xgspon();

  lock(env);
  XgtcFrameSpec spec = env.empty_spec();
  uint32_t space = env.payload_bytes();
  for (unsigned round = 0; round < 3; ++round) {
    for (uint32_t residue = 0; residue < 16; ++residue) {
      const uint32_t length = 16 * uint32_t(h.random_below(10)) + residue;
      spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), length));
      space -= xgem_size(length, xgspon);
    }
    spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), 0));
    space -= xgem_size(0, xgspon);
  }
  env.send(spec);

  // the cut: 300 words of loss a random distance into a frame of 3,000 bytes
  spec = env.empty_spec();
  space = env.payload_bytes();
  add_frames(env, spec, space, ids, [&h]() { return 2000 + uint32_t(h.random_below(1001)); });
  const TxFrame& cut = env.send(spec);
  const PlacedXgem victim = env.built.back().xgem[spec.xgem.size() / 2];
  const uint64_t cut_bit = DecryptEnv::line_bit_of(cut, victim.offset + kXgemHeaderBytes + 64 +
                                                             uint32_t(h.random_below(victim.sdu.size() - 600)));
  auto small_frames = [&]() {
    for (unsigned i = 0; i < 3; ++i) {
      spec = env.empty_spec();
      space = env.payload_bytes();
      add_frames(env, spec, space, ids, [&h]() { return uint32_t(h.random_below(200)); });
      env.send(spec);
    }
  };
  small_frames();

  // The second cut falls on the codeword boundary just after the header of
  // an encrypted frame. XGS-PON headers sit 4 bytes off the boundaries, so
  // there one payload word of the frame arrives, and in XG-PON none.
  spec = env.empty_spec();
  space = env.payload_bytes();
  const uint32_t boundary = kRsK * (40 + uint32_t(h.random_below(40)));
  const uint32_t header_at = boundary - kXgemHeaderBytes - (xgspon ? 4 : 0);
  uint32_t position = header_bytes(0, 0);
  while (header_at - position > 700) {
    const uint32_t length = 100 + uint32_t(h.random_below(500));
    spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), length));
    position += xgem_size(length, xgspon);
  }
  spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)),
                               header_at - position - kXgemHeaderBytes));
  spec.xgem.push_back(env.xgem(ids[h.random_below(2)], 1 + unsigned(h.random_below(2)), 2000));
  space -= header_at + xgem_size(2000, xgspon) - header_bytes(0, 0);
  add_frames(env, spec, space, ids, [&h]() { return uint32_t(h.random_below(2000)); });
  // the frames sent next can move the line's frame list, so the SFC is
  // copied rather than read through the reference later
  const TxFrame& boundary_cut = env.send(spec);
  const uint64_t boundary_sfc = boundary_cut.spec.sfc;
  const uint64_t boundary_word = env.bench.serdes.word_of(DecryptEnv::line_bit_of(boundary_cut, boundary)) + 1;
  small_frames();

  env.bench.keep_predictions = true;
  env.bench.start();
  env.bench.serdes.add_loss(env.bench.serdes.word_of(cut_bit), 300, Serdes::Loss::kSdLow);
  env.bench.serdes.add_loss(boundary_word, 300, Serdes::Loss::kSdLow);
  env.bench.run_past(env.bench.line.frames().back());
  env.bench.finish();

  std::array<unsigned, 16> residues{};
  unsigned empty = 0;
  for (const PortPacket& packet : env.packets) {
    const PlacedXgem* placed = env.sent_frame(packet.user.sfc, packet.user.hdr_word);
    if (!placed || placed->sdu.size() != packet.bytes.size() || !placed->encrypted) continue;
    if (packet.bytes != placed->sdu) continue;
    ++residues[placed->sdu.size() % 16];
    empty += placed->sdu.empty();
  }
  for (unsigned r = 0; r < 16; ++r) expect_at_least(h, "clear frames of PLI " + std::to_string(r) + " modulo 16", residues[r], 2);
  expect_at_least(h, "clear frames of PLI 0", empty, 2);
  unsigned truncated = 0;
  bool at_boundary = false;
  for (const FramePrediction& p : env.bench.predictions) {
    for (const XgemRx& xgem : p.xgem) {
      if (!xgem.truncated || xgem.header.key_index == 0) continue;
      ++truncated;
      at_boundary = at_boundary || (p.sfc == boundary_sfc && xgem.hdr_word == header_at / 4 &&
                                    xgem.payload.size() == (xgspon ? 4u : 0u));
    }
  }
  expect_at_least(h, "encrypted frames truncated", truncated, 2);
  if (!at_boundary) h.fail("onu: the second cut did not fall just after the header at word " + std::to_string(header_at / 4));
  if (!xgspon) expect_at_least(h, "truncated frames ending in an empty beat", env.empty_ends, 1);
  if (drops(env) != 0) h.fail("onu: the model drops " + std::to_string(drops(env)) + " frames");
  std::printf("onu_decrypt_pli: %u encrypted frames truncated, one of them at the codeword boundary after its header\n",
              truncated);
  env.report("onu_decrypt_pli");
}

// An APB reset alone and a line reset alone while a packet of encrypted
// traffic enters the stage, each followed by an access in the first pclk
// cycle after it. The APB reset keeps the slots, KEY_STATUS and the
// traffic. The line reset empties the stage, so the packets in it never
// leave the port, and clears the slots, so frames are dropped as slot not
// valid until the keys are committed again.
HBL_TEST(onu_decrypt_resets) {
  DecryptEnv env(h);
  h.set_watchdog(60'000'000);
  const std::vector<uint32_t> ids = env.port_ids(2);
  const std::vector<PortEntry> entries = {DecryptEnv::entry(ids[0], kKeyUnicast), DecryptEnv::entry(ids[1], kKeyBroadcast)};
  env.configure(entries);
  const OnuConfig configured = env.bench.config;
  std::array<aes::Key, kKeySlots> keys;
  for (unsigned slot = 0; slot < kKeySlots; ++slot) {
    keys[slot] = random_key(h);
    env.load_key(slot, keys[slot]);
  }
  auto wait_access = [&h]() {
    for (unsigned i = 0; i < 2000 && h.apb_busy(); ++i) h.run_pclk_cycles(1);
    if (h.apb_busy()) h.fatal("onu: APB access never ended");
  };

  auto traffic = [&](bool payload) {
    XgtcFrameSpec spec = env.empty_spec();
    uint32_t space = env.payload_bytes();
    if (payload) add_frames(env, spec, space, ids, [&h]() { return uint32_t(h.random_below(400)); });
    env.send(spec);
    return env.bench.line.frames().size() - 1;
  };
  lock(env);
  const size_t before = traffic(true);
  const size_t after_apb = traffic(true);
  const size_t cut = traffic(true);
  traffic(true);
  const size_t dropped = traffic(true);
  traffic(true);
  traffic(true);
  env.bench.send_quiet();
  env.bench.start();
  const auto& frames = env.bench.line.frames();

  // APB reset in the payload of a frame of encrypted traffic, while a
  // packet enters the stage
  env.bench.run_to_middle(frames[before]);
  h.run_line_cycles(h.random_below(uint64_t(kFrameBits) / 4 / uint64_t(h.width())));
  for (unsigned i = 0; i < 2000 && env.latency.entering() < 2; ++i) h.run_line_cycles(1);
  if (env.latency.entering() < 2) h.fail("onu: no packet entered the stage in the frame of the APB reset");
  h.set_apb_reset(true);
  h.run_pclk_cycles(1 + h.random_below(40));
  h.set_apb_reset(false);
  h.apb_start(false, xgtc_reg(HBL_XGTC_KEY_STATUS_OFFSET), 0);
  wait_access();
  if (h.apb_last_error() || h.apb_last_rdata() != 0xF) {
    h.fail("onu: the read of KEY_STATUS in the first cycle after the APB reset gave " + hex(h.apb_last_rdata()) +
           (h.apb_last_error() ? " with PSLVERR" : "") + ", expected 0xf");
  }
  const size_t changes_before = env.bench.key_changes.size();
  env.bench.run_to_middle(frames[after_apb]);
  if (env.bench.key_changes.size() != changes_before) h.fail("onu: the key slots changed at the APB reset");

  // line reset in the payload of a frame of encrypted traffic, while a
  // packet enters the stage
  env.bench.run_to_middle(frames[cut]);
  h.run_line_cycles(h.random_below(2000));
  for (unsigned i = 0; i < 2000 && env.latency.entering() < 2; ++i) h.run_line_cycles(1);
  if (env.latency.entering() < 2) h.fail("onu: no packet entered the stage in the frame of the line reset");
  env.line_reset();
  h.run_line_cycles(1 + h.random_below(60));
  h.set_line_reset(false);
  h.apb_start(false, xgtc_reg(HBL_XGTC_KEY_STATUS_OFFSET), 0);
  wait_access();
  if (!h.apb_last_error() && h.apb_last_rdata() != 0) {
    h.fail("onu: KEY_STATUS reads " + hex(h.apb_last_rdata()) + " in the first cycle after the line reset");
  }
  h.run_pclk_cycles(10);
  if (env.bench.read(xgtc_reg(HBL_XGTC_KEY_STATUS_OFFSET)) != 0) h.fail("onu: KEY_STATUS not 0 after the line reset");

  // the PHY and the table again, no keys: the next frame's are dropped
  const SyncConfig sync;
  env.bench.write(HBL_SYNC_CTRL_OFFSET, sync.to_register());
  env.bench.write(HBL_LOS_CTRL_OFFSET, sync.los_run & HBL_LOS_CTRL_LOS_RUN_MASK);
  env.bench.configure(configured, frames[cut].spec.sfc + 1);
  const uint64_t invalid_before = outcome(env, KeyOutcome::kDropInvalid);
  env.bench.run_past(frames[dropped]);
  for (unsigned slot = 0; slot < kKeySlots; ++slot) env.bench.commit_key(slot, true, keys[slot]);
  env.bench.wait_keys();
  env.bench.run_past(frames.back());
  env.bench.finish();

  // the packets of the cut frame that left before the reset, each in clear
  // and the last one perhaps without TLAST
  unsigned whole = 0, partial = 0;
  for (const std::vector<XgemStreamBeat>& packet : env.bench.cut_packets) {
    const XgemUser user = decode_user(packet.back().user);
    const PlacedXgem* placed = env.sent_frame(user.sfc, user.hdr_word);
    const std::vector<uint8_t> bytes = packet_bytes(packet, h.width());
    if (user.sfc != frames[cut].spec.sfc || !placed) {
      h.fail("onu: a packet at the line reset is not of the frame it cut: " + user.describe());
      continue;
    }
    if (packet.back().last) {
      ++whole;
      if (bytes != placed->sdu) h.fail("onu: the packet of hdr_word " + std::to_string(user.hdr_word) + " before the line reset differs");
    } else {
      ++partial;
      if (bytes.size() > placed->sdu.size() || !std::equal(bytes.begin(), bytes.end(), placed->sdu.begin())) {
        h.fail("onu: the packet cut by the line reset differs");
      }
    }
  }
  if (partial > 1) h.fail("onu: " + std::to_string(partial) + " packets cut by the line reset");
  expect_at_least(h, "packets of the cut frame before the line reset", whole, 10);
  expect_at_least(h, "packets in the stage at the line reset", env.latency.lost_at_reset, 1);
  std::printf("onu_decrypt_resets: %u packets of the cut frame before the line reset, %u cut by it\n", whole, partial);
  expect_at_least(h, "drops for a slot not valid after the line reset", outcome(env, KeyOutcome::kDropInvalid) - invalid_before, 10);
  expect_at_least(h, "frames decrypted", outcome(env, KeyOutcome::kDecrypted), 40);
  env.report("onu_decrypt_resets");
}
