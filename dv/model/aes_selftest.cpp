#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "aes128.h"
#include "hbl_model.h"
#include "xgtc_model.h"

using namespace hbl_model;
using namespace hbl_model::xgtc;

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string& what) {
  ++checks;
  if (condition) return;
  if (failures < 30) std::fprintf(stderr, "aes_selftest: %s\n", what.c_str());
  ++failures;
}

aes::Key random_key(std::mt19937_64& rng) {
  aes::Key key{};
  for (uint8_t& byte : key) byte = uint8_t(rng());
  return key;
}

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (uint8_t& byte : bytes) byte = uint8_t(rng());
  return bytes;
}

// cipher against the known answers of FIPS-197

void check_cipher() {
  struct Vector {
    const char* key;
    const char* plain;
    const char* cipher;
  };
  const Vector vectors[] = {
      {"000102030405060708090a0b0c0d0e0f", "00112233445566778899aabbccddeeff", "69c4e0d86a7b0430d8cdb78070b4c55a"},
      {"2b7e151628aed2a6abf7158809cf4f3c", "3243f6a8885a308d313198a2e0370734", "3925841d02dc09fbdc118597196a0b32"},
  };
  for (const Vector& v : vectors) {
    const aes::Block out = aes::encrypt(aes::block_from_hex(v.plain), aes::block_from_hex(v.key));
    check(aes::to_hex(out) == v.cipher, std::string("cipher: key ") + v.key + " gives " + aes::to_hex(out));
  }

  // S-box: a permutation with the values of the standard's table at its corners
  std::set<uint8_t> values;
  for (unsigned x = 0; x < 256; ++x) values.insert(aes::sbox(uint8_t(x)));
  check(values.size() == 256, "sbox: not a permutation");
  check(aes::sbox(0x00) == 0x63 && aes::sbox(0x01) == 0x7c && aes::sbox(0x53) == 0xed && aes::sbox(0xff) == 0x16,
        "sbox: corner values");

  // key expansion: first and last round keys of the standard's example
  const aes::RoundKeys round_keys = aes::expand_key(aes::block_from_hex("2b7e151628aed2a6abf7158809cf4f3c"));
  check(aes::to_hex(round_keys[1]) == "a0fafe1788542cb123a339392a6c7605", "key expansion: round 1");
  check(aes::to_hex(round_keys[10]) == "d014f9a8c9ee2589e13f0cc8b6630ca6", "key expansion: round 10");
}

// counter blocks and the keystream

void check_counter(std::mt19937_64& rng) {
  // every SFC bit but 50, and hdr_word without its two low bits
  const uint64_t sfc = (uint64_t(1) << 51) - 1;
  const aes::Block initial = aes::initial_counter(sfc, 0x1237);
  const uint64_t half = ((uint64_t(1) << 50) - 1) << 14 | 0x48D;
  check(aes::high_of(initial) == half && aes::low_of(initial) == half,
        "counter: initial block " + aes::to_hex(initial));
  check(aes::initial_counter(0x4A5A5A5A5A5A5ull, 8464 * 4) == aes::initial_counter(0x0A5A5A5A5A5A5ull, 8464 * 4 + 3),
        "counter: bit 50 or the low hdr_word bits used");
  check(aes::low_of(aes::initial_counter(0, 33856)) == 8464, "counter: IFC of the last header word");
  check(aes::add(aes::block_of(5, ~uint64_t(0)), 1) == aes::block_of(6, 0), "counter: carry into the high half");
  check(aes::add(aes::block_of(~uint64_t(0), ~uint64_t(0)), 2) == aes::block_of(0, 1), "counter: modulo 2^128");

  for (unsigned n = 0; n < 40; ++n) {
    const aes::Key key = random_key(rng);
    const uint64_t frame_sfc = rng() & kFieldMask;
    const uint32_t hdr_word = uint32_t(rng() % 33857);
    const std::vector<uint8_t> plain = random_bytes(rng, rng() % 300);
    const std::vector<uint8_t> sent = aes::xgem_crypt(key, frame_sfc, hdr_word, plain);
    check(aes::xgem_crypt(key, frame_sfc, hdr_word, sent) == plain, "ctr: no round trip");

    // byte p from block p div 16, worked out block by block
    const aes::Block first = aes::initial_counter(frame_sfc, hdr_word);
    bool same = true;
    for (size_t p = 0; p < plain.size(); ++p) {
      const aes::Block stream = aes::encrypt(aes::add(first, p / 16), key);
      same = same && sent[p] == (plain[p] ^ stream[p % 16]);
    }
    check(same, "ctr: keystream bytes");

    // a tail from any byte on
    if (plain.empty()) continue;
    const size_t from = rng() % plain.size();
    std::vector<uint8_t> tail(plain.begin() + long(from), plain.end());
    aes::ctr_apply(key, first, tail.data(), tail.size(), from);
    check(std::equal(tail.begin(), tail.end(), sent.begin() + long(from)),
          "ctr: tail from byte " + std::to_string(from));
  }
}

// the OLT encrypts, the receiver delivers, the stage decides

const uint32_t kUnicastPort = 0x1001;
const uint32_t kBroadcastPort = 0x1002;
const uint32_t kClearPort = 0x2abc;
const uint32_t kBothPort = 0x3000;  // a unicast and a broadcast entry

OnuConfig key_config(bool xgspon) {
  OnuConfig config;
  config.xgspon = xgspon;
  config.us_frame_words = xgspon ? 38880 : 9720;
  config.onu_id = 0x123;
  config.onu_id_valid = true;
  config.ports = {{true, kUnicastPort, false, kKeyUnicast},    {true, kBroadcastPort, true, kKeyBroadcast},
                  {true, kClearPort, false, kKeyNone},         {true, kBothPort, false, kKeyUnicast},
                  {true, kBothPort, false, kKeyBroadcast},     {false, 0x1003, false, kKeyUnicast}};
  config.ploam_depth = 8;
  return config;
}

OltKeys olt_keys(std::mt19937_64& rng) {
  OltKeys keys;
  for (unsigned slot = 0; slot < kKeySlots; ++slot) keys.set(slot, random_key(rng));
  keys.port_key_type = {{kUnicastPort, kKeyUnicast}, {kBroadcastPort, kKeyBroadcast}, {kBothPort, kKeyUnicast}};
  return keys;
}

XgtcFrameSpec key_spec(std::mt19937_64& rng, bool xgspon, unsigned frames) {
  const uint32_t ports[] = {kUnicastPort, kBroadcastPort, kClearPort, kBothPort};
  XgtcFrameSpec spec;
  spec.xgspon = xgspon;
  for (unsigned i = 0; i < frames; ++i) {
    XgemSpec xgem;
    xgem.header.port_id = ports[i % 4];
    xgem.header.key_index = (i / 4) % 4;
    xgem.sdu = random_bytes(rng, i == 5 ? 16383 : i % 7 == 0 ? 0 : rng() % 200);
    spec.xgem.push_back(xgem);
  }
  return spec;
}

void check_frames(std::mt19937_64& rng, bool xgspon) {
  const std::string mode = xgspon ? "XGS-PON " : "XG-PON ";
  const OnuConfig config = key_config(xgspon);
  const OltKeys keys = olt_keys(rng);
  KeySlots slots = keys.slots;
  slots[3] = KeySlot();  // broadcast key 2 not loaded at the ONU
  for (uint64_t sfc : {uint64_t(0x123456789ull), (uint64_t(1) << 50) | 0x77, kFieldMask}) {
    XgtcFrameSpec spec = key_spec(rng, xgspon, 32);
    spec.keys = &keys;
    spec.sfc = sfc;
    const XgtcFrame frame = build_frame(spec);
    OnuPredictor predictor(config);
    const FramePrediction got = predictor.frame(clean_delivery(frame.bytes, sfc));
    check(got.xgem.size() == 32, mode + "frames delivered by the receiver");

    EventCounts counts;
    unsigned encrypted = 0;
    for (size_t i = 0; i < got.xgem.size() && i < frame.xgem.size(); ++i) {
      const XgemRx& rx = got.xgem[i];
      const PlacedXgem& placed = frame.xgem[i];
      const unsigned key_index = unsigned(i / 4) % 4;
      const uint32_t port = rx.header.port_id;
      const unsigned type = port == kUnicastPort ? 1 : port == kBroadcastPort ? 2 : port == kBothPort ? 3 : 0;
      check(rx.key_type == type, mode + "key type of port " + std::to_string(port));
      const bool olt_encrypts = (key_index == 1 || key_index == 2) && (port == kUnicastPort || port == kBroadcastPort ||
                                                                       port == kBothPort);
      check(placed.encrypted == olt_encrypts && (placed.sent != placed.sdu) == (olt_encrypts && !placed.sdu.empty()),
            mode + "OLT encryption of frame " + std::to_string(i));
      if (placed.encrypted) ++encrypted;
      check(rx.payload == placed.sent, mode + "receiver payload is the sent one");

      const KeyDecision decision = key_decision(rx.header.key_index, rx.key_type, slots);
      KeyOutcome want = KeyOutcome::kClear;
      if (key_index == 3) {
        want = KeyOutcome::kDropReserved;
      } else if (key_index != 0 && (type == 0 || type == 3)) {
        want = KeyOutcome::kDropType;
      } else if (key_index == 2 && type == 2) {
        want = KeyOutcome::kDropInvalid;
      } else if (key_index != 0) {
        want = KeyOutcome::kDecrypted;
      }
      check(decision.outcome == want, mode + "frame " + std::to_string(i) + " " + outcome_name(decision.outcome) +
                                          ", want " + outcome_name(want));
      if (want == KeyOutcome::kDecrypted) {
        check(decision.slot == placed.slot && decision.key == placed.key, mode + "slot of frame " + std::to_string(i));
        check(decrypt_frame(rx, decision).payload == placed.sdu, mode + "plaintext of frame " + std::to_string(i));
      } else if (!decision.dropped()) {
        check(decrypt_frame(rx, decision).payload == placed.sdu, mode + "clear frame " + std::to_string(i));
      }
      count_outcome(rx, decision, counts);
    }
    check(encrypted == 12, mode + "encrypted frames " + std::to_string(encrypted));
    // two frames of every port and key index: index 0 in clear, 3 dropped,
    // 1 and 2 decrypted on the unicast and broadcast ports but for the
    // missing broadcast key 2, and dropped on the others for their key type
    check(counts.frame_delivered == 14 && counts.drop_key_reserved == 8 && counts.drop_key_type == 8 &&
              counts.drop_key_invalid == 2,
          mode + "counts " + counts.describe());
    check(counts.frame_decrypted[0] == 2 && counts.frame_decrypted[1] == 2 && counts.frame_decrypted[2] == 2 &&
              counts.frame_decrypted[3] == 0,
          mode + "decrypted per slot " + counts.describe());

    const FramePrediction port = at_port(got, slots);
    bool plain = port.xgem.size() == 14;
    for (size_t i = 0; plain && i < port.xgem.size(); ++i) {
      const PlacedXgem* placed = nullptr;
      for (const PlacedXgem& p : frame.xgem) placed = p.offset == 4 * port.xgem[i].hdr_word ? &p : placed;
      plain = placed && port.xgem[i].payload == placed->sdu;
    }
    check(plain && port.events.frame_delivered == 14 && port.events.key_drops() == 18 &&
              port.events.frame_idle == got.events.frame_idle,
          mode + "at the port: " + port.events.describe());

    const Intended meant = intended(frame, spec, config, slots);
    check(meant.events.frame_delivered == counts.frame_delivered && meant.events.key_drops() == counts.key_drops() &&
              meant.events.frame_decrypted == counts.frame_decrypted && meant.delivered.size() == 14,
          mode + "intended behind the stage: " + meant.events.describe());
    check(decrypt_registers(counts)[4] == 8 && (irq_bits(counts) >> 18 & 1), mode + "registers and IRQ bit 18");

    // a cut inside the long encrypted frame: decrypted up to its last byte
    DeliveredFrame cut = clean_delivery(frame.bytes, sfc);
    const uint32_t cut_at = (frame.xgem[5].offset + 8 + 5000) / kRsK + 1;
    cut.bytes.resize(cut_at * kRsK);
    cut.uncorrectable.resize(cut_at);
    cut.truncated = true;
    OnuPredictor cut_predictor(config);
    const FramePrediction short_frame = cut_predictor.frame(cut);
    check(short_frame.xgem.size() == 6 && short_frame.xgem[5].truncated, mode + "truncated frame");
    if (short_frame.xgem.size() == 6) {
      const XgemRx& rx = short_frame.xgem[5];
      const KeyDecision decision = key_decision(rx.header.key_index, rx.key_type, slots);
      const std::vector<uint8_t> plain = decrypt_frame(rx, decision).payload;
      check(decision.outcome == KeyOutcome::kDecrypted && plain.size() > 5000 && plain.size() < 16383 &&
                std::equal(plain.begin(), plain.end(), frame.xgem[5].sdu.begin()),
            mode + "truncated frame decrypted up to its cut");
    }
  }

  // a build without keys leaves every frame in clear, as before
  XgtcFrameSpec spec = key_spec(rng, xgspon, 16);
  const XgtcFrame frame = build_frame(spec);
  bool clear = true;
  for (const PlacedXgem& placed : frame.xgem) clear = clear && !placed.encrypted && placed.sent == placed.sdu;
  check(clear, mode + "frames encrypted without keys");
}

// slots over cycles

void check_history() {
  KeySlotHistory history;
  aes::Key one{}, two{};
  one[0] = 1;
  two[0] = 2;
  history.commit(100, 0, true, one);
  history.commit(100, 1, true, two);
  history.commit(200, 0, true, two);
  history.clear(300, 1);
  check(!history.at(100)[0].valid && history.at(101)[0].valid && history.at(101)[1].key == two,
        "history: commit at 100");
  check(history.at(200)[0].key == one && history.at(201)[0].key == two, "history: commit at 200");
  check(history.at(300)[1].valid && !history.at(301)[1].valid && history.at(301)[1].key == aes::Key{},
        "history: clear");
  check(history.during(150, 250).size() == 2 && history.during(0, 100).size() == 1 &&
            history.during(0, UINT64_MAX).size() == 4,
        "history: versions in a window");
  history.line_reset(400);
  check(!history.at(401)[0].valid && history.at(400)[0].valid && history.commits() == 4, "history: line reset");
}

// the scoreboard with the stage

struct Packet {
  XgemRx frame;  // as it leaves the port
  uint64_t cycle;
};

void send(XgemStreamChecker& checker, const Packet& packet, int width, bool wrong_data = false) {
  std::vector<XgemBeat> beats = packet.frame.beats(width, true);
  if (wrong_data && !beats.empty() && beats.front().keep) beats.front().data ^= uint64_t(1) << (width - 1);
  XgemUser user = user_of(packet.frame);
  for (size_t i = 0; i < beats.size(); ++i) {
    user.errored = beats[i].errored;
    checker.beat(beats[i].data, beats[i].keep, beats[i].last, user, packet.cycle + i);
  }
}

void check_checker(std::mt19937_64& rng, int width) {
  const std::string tag = "checker W = " + std::to_string(width) + ": ";
  const OnuConfig config = key_config(false);
  OltKeys keys = olt_keys(rng);
  XgtcFrameSpec spec;
  const uint32_t ports[] = {kUnicastPort, kUnicastPort, kClearPort, kUnicastPort, kBroadcastPort, kClearPort};
  const unsigned indices[] = {1, 1, 0, 3, 1, 1};
  for (unsigned i = 0; i < 6; ++i) {
    XgemSpec xgem;
    xgem.header.port_id = ports[i];
    xgem.header.key_index = indices[i];
    xgem.sdu = random_bytes(rng, 40 + 13 * i);
    spec.xgem.push_back(xgem);
  }
  spec.keys = &keys;
  spec.sfc = 0x4000000000123ull;
  const XgtcFrame frame = build_frame(spec);
  OnuPredictor predictor(config);
  const FramePrediction got = predictor.frame(clean_delivery(frame.bytes, spec.sfc));
  check(got.xgem.size() == 6, tag + "frames");
  if (got.xgem.size() != 6) return;

  // slot 0 loaded in cycle 1000, slot 2 there from the start. Frame 0 starts
  // at the stage in cycle 1000 and is dropped, frame 1 in 1001 and is
  // decrypted; frame 3 has key index 3 and frame 5 no key type.
  const uint64_t commit = 1000;
  const uint64_t stage[] = {commit, commit + 1, commit + 40, commit + 60, commit + 80, commit + 120};
  auto port_frame = [&](unsigned i, const KeySlots& slots) {
    return decrypt_frame(got.xgem[i], key_decision(got.xgem[i].header.key_index, got.xgem[i].key_type, slots));
  };
  for (unsigned variant = 0; variant < 6; ++variant) {
    const std::string at = tag + "variant " + std::to_string(variant) + ": ";
    KeySlotHistory history;
    history.commit(10, 2, true, keys.slots[2].key);
    history.commit(commit, 0, true, keys.slots[0].key);
    XgemStreamChecker checker(width, true);
    checker.set_decrypt(&history);
    const std::string dump = "aes_selftest_dump_" + std::to_string(width) + ".txt";
    if (variant == 0) checker.set_dump(dump);

    // the first packet can come before its frame is predicted
    if (variant != 4) checker.expect(got);
    Packet one{port_frame(1, history.at(stage[1])), stage[1] + kDecryptLatency};
    if (variant == 1) one.cycle = stage[0] + kDecryptLatency;  // would take the old slot
    if (variant == 2) {
      send(checker, {port_frame(0, keys.slots), stage[0] + kDecryptLatency}, width);  // a dropped frame leaves
    }
    send(checker, one, width, variant == 3);
    if (variant == 4) checker.expect(got);
    if (variant != 5) send(checker, {port_frame(2, history.at(stage[2])), stage[2] + kDecryptLatency}, width);
    send(checker, {port_frame(4, history.at(stage[4])), stage[4] + kDecryptLatency}, width);
    checker.finish();

    const EventCounts& counts = checker.port_counts();
    if (variant == 0 || variant == 4) {
      check(checker.errors().empty(), at + "errors: " + (checker.errors().empty() ? "" : checker.errors().front()));
      check(counts.frame_delivered == 3 && counts.frame_decrypted[0] == 1 && counts.frame_decrypted[2] == 1 &&
                counts.drop_key_invalid == 1 && counts.drop_key_reserved == 1 && counts.drop_key_type == 1,
            at + "counts " + counts.describe());
      check(checker.frames_checked() == 3 && checker.pending() == 0, at + "frames checked");
    } else {
      check(!checker.errors().empty(), at + "fault not found");
    }
    if (variant != 0) continue;

    // the dump: the two decrypted frames, received payload and the delivered one
    std::ifstream in(dump);
    std::string line;
    std::vector<std::string> lines;
    while (std::getline(in, line)) lines.push_back(line);
    check(lines.size() == 2, at + "dump lines " + std::to_string(lines.size()));
    if (lines.size() != 2) continue;
    std::istringstream fields(lines[0]);
    std::string sfc_text, word_text, key_text, sent_text, plain_text;
    fields >> sfc_text >> word_text >> key_text >> sent_text >> plain_text;
    check(sfc_text == "4000000000123" && word_text == std::to_string(frame.xgem[1].offset / 4) &&
              key_text == aes::to_hex(keys.slots[0].key) &&
              sent_text == aes::to_hex(frame.xgem[1].sent.data(), frame.xgem[1].sent.size()) &&
              plain_text == aes::to_hex(frame.xgem[1].sdu.data(), frame.xgem[1].sdu.size()),
          at + "dump line " + lines[0]);
    std::remove(dump.c_str());
  }

  // settle before a snapshot decides the frames that never came
  KeySlotHistory history;
  XgemStreamChecker checker(width, true);
  checker.set_decrypt(&history);
  checker.expect(got);
  send(checker, {port_frame(2, history.latest()), 5000}, width);
  checker.settle(9000);
  check(checker.errors().empty() && checker.pending() == 0 && checker.port_counts().drop_key_invalid == 3 &&
            checker.port_counts().drop_key_type == 1 && checker.port_counts().drop_key_reserved == 1,
        tag + "settle: " + checker.port_counts().describe());
  checker.finish();
  check(checker.errors().empty(), tag + "finish after the settle");

  // beats without a cycle take the slots as they stand last
  KeySlotHistory loaded;
  loaded.commit(0, 0, true, keys.slots[0].key);
  XgemStreamChecker timeless(width, true);
  timeless.set_decrypt(&loaded);
  timeless.expect(got);
  for (unsigned i : {0u, 1u, 2u}) {
    const XgemRx out = port_frame(i, loaded.latest());
    XgemUser user = user_of(out);
    for (const XgemBeat& beat : out.beats(width, true)) {
      user.errored = beat.errored;
      timeless.beat(beat.data, beat.keep, beat.last, user);
    }
  }
  timeless.finish();
  check(timeless.errors().empty() && timeless.port_counts().frame_decrypted[0] == 2 &&
            timeless.port_counts().drop_key_invalid == 1,
        tag + "beats without a cycle: " + timeless.port_counts().describe() +
            (timeless.errors().empty() ? "" : " " + timeless.errors().front()));

  // a line reset loses the frames in flight without events
  XgemStreamChecker reset(width, true);
  reset.set_decrypt(&history);
  reset.expect(got);
  send(reset, {port_frame(2, history.latest()), 5000}, width);
  check(reset.line_reset() == 3 && reset.port_counts().frame_delivered == 0, tag + "line reset");
  reset.finish();
  check(reset.errors().empty(), tag + "errors after the line reset");

  // no stage: key indices pass as before
  XgemStreamChecker plain(width, true);
  plain.expect(got);
  for (unsigned i = 0; i < 6; ++i) send(plain, {got.xgem[i], 100 * i}, width);
  plain.finish();
  check(plain.errors().empty() && plain.frames_checked() == 6 && plain.port_counts().frame_delivered == 0,
        tag + "without the stage");
}

// Random frames through the receiver, a stage run from key_decision with
// commits landing on and next to first beats, and the scoreboard, which must
// find the same outcomes from the packets alone.
void check_random_stage(std::mt19937_64& rng, int width, bool xgspon) {
  const std::string tag = std::string("random stage ") + (xgspon ? "XGS-PON" : "XG-PON") + " W = " +
                          std::to_string(width) + ": ";
  OnuConfig config = key_config(xgspon);
  config.ports.clear();
  const uint32_t port_ids[] = {0x1001, 0x1002, 0x1003, 0x2abc};
  // second entries: the first two Port-IDs keep a usable key type, the
  // others take any, which ORs
  const unsigned types[] = {kKeyUnicast, kKeyBroadcast, unsigned(rng() % 4), kKeyNone};
  for (unsigned p = 0; p < 8; ++p) {
    unsigned type = types[p % 4];
    if (p >= 4) type = p < 6 ? (rng() % 2 ? type : kKeyNone) : unsigned(rng() % 4);
    config.ports.push_back({p != 7, port_ids[p % 4], p == 0, type});
  }
  OltKeys keys = olt_keys(rng);
  keys.port_key_type = {{0x1001, kKeyUnicast}, {0x1002, kKeyBroadcast}, {0x1003, kKeyUnicast}};
  RandomOptions options;
  options.xgspon = xgspon;
  options.onu_id = 0x123;
  options.port_ids = {0x1001, 0x1002, 0x1003, 0x2abc};
  options.max_frames = 60;
  options.max_sdu = 300;
  options.header_flip_rate = 0;

  KeySlotHistory history;
  XgemStreamChecker checker(width, true);
  checker.set_decrypt(&history);
  EventCounts want;
  uint64_t cycle = 100;
  unsigned on_first_beat = 0;
  for (unsigned n = 0; n < 16; ++n) {
    XgtcFrameSpec spec = random_frame(rng, options);
    spec.keys = &keys;
    spec.sfc = (rng() & kFieldMask) | (n % 2 ? uint64_t(1) << 50 : 0);
    const XgtcFrame frame = build_frame(spec);
    OnuPredictor predictor(config);
    const FramePrediction got = predictor.frame(clean_delivery(frame.bytes, spec.sfc));
    std::vector<std::pair<XgemRx, uint64_t>> packets;
    for (const XgemRx& rx : got.xgem) {
      const uint64_t first = cycle;
      const size_t beats = rx.beats(width, true).size();
      cycle += beats + rng() % 3;
      // now and then a commit in the cycle of the first beat or the one before
      if (rng() % 4 == 0) {
        const uint64_t at = first - rng() % 2;
        if (at == first) ++on_first_beat;
        const unsigned slot = unsigned(rng() % kKeySlots);
        const bool valid = rng() % 3 != 0;
        history.commit(at, slot, valid, rng() % 2 ? keys.slots[slot].key : random_key(rng));
      }
      const KeyDecision decision = key_decision(rx.header.key_index, rx.key_type, history.at(first));
      count_outcome(rx, decision, want);
      if (!decision.dropped()) packets.emplace_back(decrypt_frame(rx, decision), first + kDecryptLatency);
    }
    // the packets of a frame can reach the scoreboard before its prediction
    const size_t early = packets.empty() ? 0 : rng() % 3;
    for (size_t i = 0; i < early && i < packets.size(); ++i) send(checker, {packets[i].first, packets[i].second}, width);
    checker.expect(got);
    for (size_t i = early; i < packets.size(); ++i) send(checker, {packets[i].first, packets[i].second}, width);
  }
  checker.finish();
  const EventCounts& seen = checker.port_counts();
  check(checker.errors().empty(), tag + (checker.errors().empty() ? "" : checker.errors().front()));
  check(seen.frame_delivered == want.frame_delivered && seen.frame_errored == want.frame_errored &&
            seen.frame_decrypted == want.frame_decrypted && seen.drop_key_reserved == want.drop_key_reserved &&
            seen.drop_key_invalid == want.drop_key_invalid && seen.drop_key_type == want.drop_key_type,
        tag + "counts " + seen.describe() + ", stage " + want.describe());
  uint64_t decrypted = 0;
  for (uint64_t count : want.frame_decrypted) decrypted += count;
  check(decrypted > 10 && want.drop_key_invalid > 5 && want.drop_key_type > 5 && want.drop_key_reserved > 5 &&
            on_first_beat > 5,
        tag + "too few cases: " + std::to_string(on_first_beat) + " commits on a first beat, " + want.describe());
}

// vectors for the check against the cryptography package

void dump_vectors(const std::string& path, std::mt19937_64& rng) {
  std::ofstream out(path);
  if (!out) std::exit(2);
  for (unsigned n = 0; n < 400; ++n) {
    const aes::Key key = random_key(rng);
    uint64_t sfc = rng() & kFieldMask;
    if (n % 5 == 0) sfc |= uint64_t(1) << 50;
    if (n == 1) sfc = kFieldMask;
    const uint32_t hdr_word = n < 8 ? 33856 - n : uint32_t(rng() % 33857);
    const size_t length = n % 50 == 0 ? 16383 : n % 3 == 0 ? rng() % 40 : rng() % 1500;
    const std::vector<uint8_t> plain = random_bytes(rng, length);
    out << "X " << decrypt_dump_line(sfc, hdr_word, key, aes::xgem_crypt(key, sfc, hdr_word, plain), plain) << "\n";
  }
  // any 128-bit initial block, the carry across 2^64 and 2^128 included
  for (unsigned n = 0; n < 100; ++n) {
    const aes::Key key = random_key(rng);
    uint64_t low = rng();
    uint64_t high = rng();
    if (n % 4 == 0) low = ~uint64_t(0) - n;
    if (n % 8 == 0) high = ~uint64_t(0);
    const aes::Block initial = aes::block_of(high, low);
    std::vector<uint8_t> bytes = random_bytes(rng, 1 + rng() % 600);
    const std::vector<uint8_t> plain = bytes;
    aes::ctr_apply(key, initial, bytes.data(), bytes.size());
    out << "C " << aes::to_hex(initial) << " " << aes::to_hex(key) << " " << aes::to_hex(bytes.data(), bytes.size())
        << " " << aes::to_hex(plain.data(), plain.size()) << "\n";
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::mt19937_64 rng(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  std::string mode = argc > 1 ? argv[1] : "check";
  if (mode == "dump") {
    std::string dir = argc > 3 ? argv[3] : ".";
    dump_vectors(dir + "/aes_vectors.txt", rng);
    return 0;
  }
  check_cipher();
  check_counter(rng);
  for (bool xgspon : {false, true}) check_frames(rng, xgspon);
  check_history();
  for (int width : {32, 64}) check_checker(rng, width);
  for (int width : {32, 64}) {
    for (bool xgspon : {false, true}) check_random_stage(rng, width, xgspon);
  }
  std::printf("aes_selftest: %d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
