#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

#include "hbl_model.h"
#include "us_model.h"

using namespace hbl_model;

namespace {

int failures = 0;

void check(bool condition, const std::string& what) {
  if (condition) return;
  if (failures < 20) std::fprintf(stderr, "model_selftest: %s\n", what.c_str());
  ++failures;
}

std::string hex(const uint8_t* bytes, size_t count) {
  static const char digits[] = "0123456789abcdef";
  std::string out;
  for (size_t i = 0; i < count; ++i) {
    out += digits[bytes[i] >> 4];
    out += digits[bytes[i] & 15];
  }
  return out;
}

// encoder vectors, then corrupted codewords with the decoder's answer

void dump_rs(const std::string& path, std::mt19937_64& rng) {
  FILE* out = std::fopen(path.c_str(), "w");
  if (!out) std::exit(2);
  for (unsigned n = 0; n < 200; ++n) {
    uint8_t codeword[kRsN];
    for (unsigned i = 0; i < kRsK; ++i) codeword[i] = n < 2 ? uint8_t(n * 0xFF) : uint8_t(rng());
    rs_encode(codeword, codeword + kRsK);
    std::fprintf(out, "E %s %s\n", hex(codeword, kRsK).c_str(), hex(codeword + kRsK, kRsParity).c_str());

    unsigned errors = n % 24;
    for (const SymbolError& error : random_symbol_errors(rng, 0, errors)) codeword[error.position] ^= error.value;
    uint8_t decoded[kRsN];
    std::memcpy(decoded, codeword, kRsN);
    RsResult result = rs_decode(decoded);
    std::fprintf(out, "D %s %d %u %s\n", hex(codeword, kRsN).c_str(), result.uncorrectable ? 1 : 0, result.corrected,
                 hex(decoded, kRsN).c_str());
  }
  std::fclose(out);
}

void dump_hec(const std::string& path, std::mt19937_64& rng) {
  FILE* out = std::fopen(path.c_str(), "w");
  if (!out) std::exit(2);
  for (unsigned n = 0; n < 500; ++n) {
    uint64_t field = n == 0 ? 0 : n == 1 ? kFieldMask : rng() & kFieldMask;
    uint64_t structure = hec_encode(field);
    std::fprintf(out, "E %013llx %016llx\n", (unsigned long long)field, (unsigned long long)structure);
    unsigned flips = n % 5;
    uint64_t received = structure;
    for (unsigned f = 0; f < flips;) {
      uint64_t bit = uint64_t(1) << (rng() % 64);
      if ((received & bit) != (structure & bit)) continue;
      received ^= bit;
      ++f;
    }
    HecResult result = hec_decode(received);
    std::fprintf(out, "D %016llx %d %013llx\n", (unsigned long long)received, result.valid ? 1 : 0,
                 (unsigned long long)result.field);
  }
  std::fclose(out);
}

void dump_keystream(const std::string& path, std::mt19937_64& rng) {
  FILE* out = std::fopen(path.c_str(), "w");
  if (!out) std::exit(2);
  for (unsigned n = 0; n < 20; ++n) {
    uint64_t sfc = n == 0 ? 0 : n == 1 ? kFieldMask : rng() & kFieldMask;
    std::vector<uint8_t> bits = keystream_bits(sfc, 4096);
    std::string text;
    for (uint8_t bit : bits) text += char('0' + bit);
    std::vector<uint8_t> bytes = keystream_bytes(sfc);
    std::fprintf(out, "%013llx %s %s\n", (unsigned long long)sfc, text.c_str(),
                 hex(bytes.data() + bytes.size() - 16, 16).c_str());
  }
  std::fclose(out);
}

// own checks of the decoders

// the word evaluated at alpha^0 to alpha^31 by Horner's rule, symbol by symbol
std::array<uint8_t, kRsParity> direct_syndromes(const uint8_t* word) {
  std::array<uint8_t, kRsParity> syndrome{};
  for (unsigned i = 0; i < kRsParity; ++i) {
    const uint8_t root = gf_pow_alpha(int(i));
    for (unsigned k = 0; k < kRsN; ++k) syndrome[i] = gf_mul(syndrome[i], root) ^ word[k];
  }
  return syndrome;
}

void check_rs(std::mt19937_64& rng) {
  for (unsigned n = 0; n < 300; ++n) {
    uint8_t sent[kRsN];
    for (unsigned i = 0; i < kRsK; ++i) sent[i] = uint8_t(rng());
    rs_encode(sent, sent + kRsK);
    check(rs_syndrome_zero(sent), "encoded codeword has a nonzero syndrome");
    unsigned errors = n % 33;
    uint8_t word[kRsN];
    std::memcpy(word, sent, kRsN);
    for (const SymbolError& error : random_symbol_errors(rng, 0, errors)) word[error.position] ^= error.value;
    uint8_t received[kRsN];
    std::memcpy(received, word, kRsN);
    check(rs_syndromes(word) == direct_syndromes(word), "rs: syndromes differ from the word evaluated at the roots");
    RsResult result = rs_decode(word);
    if (errors <= kRsT) {
      check(!result.uncorrectable && result.corrected == errors && std::memcmp(word, sent, kRsN) == 0,
            "rs: " + std::to_string(errors) + " errors not corrected");
    } else if (!result.uncorrectable) {
      unsigned distance = 0;
      for (unsigned i = 0; i < kRsN; ++i) distance += word[i] != received[i];
      check(rs_syndrome_zero(word) && distance == result.corrected && distance <= kRsT, "rs: bad miscorrection");
    } else {
      check(std::memcmp(word, received, kRsN) == 0, "rs: flagged word altered");
    }
  }
  // r(x) = x^j mod g(x) lies one error (at x^j) from a codeword of the unshortened code
  uint8_t gen[kRsParity + 1] = {1};
  for (unsigned i = 0; i < kRsParity; ++i) {
    for (unsigned k = i + 1; k > 0; --k) gen[k] ^= gf_mul(gen[k - 1], gf_pow_alpha(int(i)));
  }
  for (unsigned power = 240; power < 255; ++power) {
    uint8_t remainder[kRsParity] = {};
    remainder[kRsParity - 1] = 1;  // x^0, highest power first
    for (unsigned step = 0; step < power; ++step) {
      uint8_t top = remainder[0];
      std::memmove(remainder, remainder + 1, kRsParity - 1);
      remainder[kRsParity - 1] = 0;
      for (unsigned k = 0; k < kRsParity; ++k) remainder[k] ^= gf_mul(top, gen[k + 1]);
    }
    uint8_t word[kRsN] = {};
    std::memcpy(word + kRsK, remainder, kRsParity);
    if (power < kRsN) {
      // inside the code the missing x^power is a single correctable error
      uint8_t copy[kRsN];
      std::memcpy(copy, word, kRsN);
      RsResult result = rs_decode(copy);
      check(!result.uncorrectable && result.corrected == 1 && copy[kRsN - 1 - power] == 1,
            "rs: single error at x^" + std::to_string(power));
    } else {
      RsResult result = rs_decode(word);
      check(result.uncorrectable, "rs: error in the shortened part not flagged at x^" + std::to_string(power));
    }
  }
}

void check_hec(std::mt19937_64& rng) {
  for (unsigned n = 0; n < 2000; ++n) {
    uint64_t field = rng() & kFieldMask;
    uint64_t structure = hec_encode(field);
    check(__builtin_popcountll(structure) % 2 == 0, "hec: parity");
    unsigned flips = n % 4;
    uint64_t received = structure;
    while (unsigned(__builtin_popcountll(received ^ structure)) < flips) received ^= uint64_t(1) << (rng() % 64);
    HecResult result = hec_decode(received);
    if (flips <= 2) {
      check(result.valid && result.field == field, "hec: " + std::to_string(flips) + " flips not corrected");
    } else {
      check(!result.valid, "hec: three flips accepted");
    }
  }
}

// generator, SerDes and predictor loopback: sync at the second PSync, payload back

void check_loopback(int width, unsigned offset, std::mt19937_64& rng) {
  LineStream line(rng());
  line.add_noise(5000);
  line.add_frames(3, kFieldMask - 1, 0x123456789ull, 0);
  FrameSpec spec;
  spec.sfc = 1;
  spec.ponid = 0x123456789ull;
  spec.sfc_flip = 0x7;
  line.add_frame(spec);
  spec.sfc = 2;
  spec.sfc_flip = 0x3;
  spec.errors.clear();
  for (unsigned cw = 0; cw < kCodewords; ++cw) {
    for (const SymbolError& error : random_symbol_errors(line.rng(), cw, cw == 9 ? 17 : 2)) spec.errors.push_back(error);
  }
  line.add_frame(spec);

  Serdes serdes(line, width, offset, rng());
  Predictor predictor(width);
  serdes.start();
  uint64_t cycle = 0;
  while (!serdes.exhausted()) predictor.push(serdes.next(cycle++));
  uint64_t loss_word = serdes.words_since_start();
  serdes.add_loss(loss_word, 10, Serdes::Loss::kSdLow);
  for (int i = 0; i < 10; ++i) predictor.push(serdes.next(cycle++));
  predictor.finish();

  std::string tag = "loopback W=" + std::to_string(width) + " offset " + std::to_string(offset) + ": ";
  check(predictor.syncs().size() == 1, tag + "sync count");
  if (predictor.syncs().empty()) return;
  check(predictor.syncs()[0].line_bit == int64_t(line.frames()[1].line_bit), tag + "sync not at the second PSync");
  check(predictor.syncs()[0].offset == (5000 + kFrameBits + offset) % unsigned(width), tag + "offset");

  unsigned frames = 0, uncorrectable = 0;
  for (const PredictedCodeword& codeword : predictor.codewords()) {
    const TxFrame* frame = line.frame_at(uint64_t(codeword.frame_line_bit));
    check(frame != nullptr, tag + "codeword from an unknown frame");
    if (!frame) return;
    if (codeword.cw_index == 0) ++frames;
    if (codeword.rs.uncorrectable) {
      ++uncorrectable;
      continue;
    }
    check(std::memcmp(codeword.delivered.data(), &frame->payload[uint64_t(codeword.cw_index) * kRsK], kRsK) == 0,
          tag + "payload mismatch in codeword " + std::to_string(codeword.cw_index));
  }
  // frames 1, 2 and 4 delivered, frame 3 discarded for its three-flip SFC
  check(frames == 3, tag + "delivered frames " + std::to_string(frames));
  check(uncorrectable == 1, tag + "uncorrectable codewords " + std::to_string(uncorrectable));
  const Counters& counters = predictor.counters();
  check(counters.frames_discarded == 1 && counters.sfc_hec_fails == 1, tag + "discard count");
  check(counters.sfc_jumps == 0, tag + "jump after wrap or discard");
  check(counters.corrected_symbols == 626 * 2, tag + "corrected symbols");
  uint32_t expected = (1u << kSyncGained) | (1u << kSfcHecFail) | (1u << kPonidChange) | (1u << kSignalLost) |
                      (1u << kUncorrectable);
  check(predictor.event_mask() == expected, tag + "events");
}

// SerDes line reset: after any number of slips the words equal those of a
// fresh SerDes that never slipped, and the slip phase counts from 0 again

void check_serdes_reset(int width, unsigned slips, std::mt19937_64& rng) {
  const unsigned spacing = 32;
  LineStream line(rng());
  line.add_noise(uint64_t(width) * spacing * (slips + unsigned(width) + 8));
  const unsigned offset = unsigned(rng() % unsigned(width));
  const uint64_t seed = rng();
  Serdes slipped(line, width, offset, seed);
  Serdes fresh(line, width, offset, seed);
  slipped.set_slip_latency(unsigned(1 + rng() % 16));
  slipped.start();
  fresh.start();
  const std::string tag = "serdes reset W=" + std::to_string(width) + " after " + std::to_string(slips) + " slips: ";

  // Runs both and compares the words after the first `skip`, in which a
  // slip can still be pending. `shift` is the slipped boundary's lead.
  uint64_t cycle = 0;
  const auto run = [&](unsigned skip, unsigned words, int64_t shift, const std::string& where) {
    for (unsigned i = 0; i < skip + words; ++i) {
      const RxWord a = slipped.next(cycle);
      const RxWord b = fresh.next(cycle++);
      if (i < skip) continue;
      const bool in_line = a.line_bit >= 0 && uint64_t(a.line_bit) + unsigned(width) <= line.bits().size();
      std::string fault;
      if (a.line_bit != b.line_bit + shift) {
        fault = "line bit " + std::to_string(a.line_bit) + ", expected " + std::to_string(b.line_bit + shift);
      } else if (shift == 0 && a.data != b.data) {
        fault = "word differs from the fresh SerDes";
      } else if (in_line && a.data != line.bits().bits(uint64_t(a.line_bit), unsigned(width))) {
        fault = "word differs from the line";
      }
      if (!fault.empty()) {
        check(false, tag + where + ", word " + std::to_string(i - skip) + ": " + fault);
        return;
      }
    }
  };

  // the slips, then one more that is still pending at the reset
  for (unsigned k = 0; k < slips; ++k) {
    slipped.slip_pulse(cycle);
    run(spacing, 0, 0, "");
  }
  check(slipped.slips() == slips, tag + std::to_string(slipped.slips()) + " slips applied");
  slipped.slip_pulse(cycle);
  slipped.line_reset();

  const uint64_t probe = line.bits().size() - 1;
  check(slipped.word_of(probe) == fresh.word_of(probe) && slipped.offset_of(probe) == fresh.offset_of(probe),
        tag + "the last line bit is placed differently from the fresh SerDes");
  run(0, 2 * spacing, 0, "after the reset");
  check(slipped.slips() == slips, tag + "the slip pending at the reset was applied");

  // the slip that completes W since the reset returns to the fresh boundary
  for (int k = 1; k <= width; ++k) {
    slipped.slip_pulse(cycle);
    run(16, spacing - 16, k % width, "slip " + std::to_string(k) + " after the reset");
  }
}

// upstream: the model's u0 and LATE verdict against the rule worked out
// here for random frame timing, profiles and both start references

void check_us_start_ref(std::mt19937_64& rng) {
  std::string report;
  const bool passed = us_model_selftest(report);
  if (!passed) std::fprintf(stderr, "%s", report.c_str());
  check(passed, "upstream model self-test");
  for (unsigned n = 0; n < 4000; ++n) {
    UsBuild build;
    build.xgspon = n % 2 == 0;
    build.width = n % 4 < 2 ? 64 : 32;
    const int64_t ratio = build.xgspon ? 1 : 4;
    UsScheduler scheduler{UsTiming(build, unsigned(rng() % 4))};
    UsFrameTable table(build.table_frames());
    UsFrameTiming frame;
    frame.sfc = rng() & kFieldMask;
    frame.arrival = int64_t(kFrameBits * 8 + rng() % (kFrameBits * 1000));
    frame.response = uint32_t(rng() % (1u << 20));
    frame.eq_delay = uint32_t(rng() % (4 * kFrameBits));
    table.add(frame);

    UsConfig config;
    config.lead = unsigned(rng() % 4096);
    config.lag = unsigned(rng() % 4096);
    config.issue_lead = 4096 + uint32_t(rng() % 20000);
    config.profile_count = 4;
    const unsigned picks[] = {0, 1, 2, 127, 254, 255};
    for (UsProfile& profile : config.profiles) profile.repeats = n % 3 ? picks[rng() % 6] : unsigned(rng() % 256);

    UsGrant grant;
    grant.sfc_low = unsigned(frame.sfc & 0xFF);
    grant.start = n % 5 == 0 ? unsigned(rng() % 4) : unsigned(rng() % build.frame_words());
    if (n % 7 == 0) grant.start = build.frame_words() - 1;
    grant.length = 1 + unsigned(rng() % 500);
    grant.profile = unsigned(rng() % 4);
    grant.start_ref = rng() % 2;

    const int64_t line_bit = frame.arrival + frame.response + frame.eq_delay;
    const int64_t frame_start = (line_bit + ratio - 1) / ratio;
    const int64_t header = grant.start_ref ? 64 * (int64_t(config.profiles[grant.profile].repeats) + 1) : 0;
    const int64_t u0 = frame_start + 32 * int64_t(grant.start) - header;
    const int64_t issue = u0 - int64_t(config.lead) - int64_t(config.issue_lead);
    // a check edge around the LATE boundary
    const int64_t per_edge = int64_t(build.width) / ratio;
    const int64_t boundary = issue / per_edge;
    const int64_t check_edge = std::max<int64_t>(0, boundary + int64_t(rng() % 5) - 2);
    const bool late = issue < check_edge * per_edge;

    const UsVerdict verdict = scheduler.check_at(grant, uint64_t(check_edge), table, config);
    const std::string tag = "upstream case " + std::to_string(n) + " (" + grant.text() + "): ";
    check(verdict.plan.u0 == u0, tag + "u0 " + std::to_string(verdict.plan.u0) + ", expected " + std::to_string(u0));
    check(verdict.issue_bit == issue, tag + "I");
    check(verdict.status == (late ? UsStatus::kLate : UsStatus::kIssued),
          tag + "verdict " + us_status_name(verdict.status));
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::mt19937_64 rng(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  std::string mode = argc > 1 ? argv[1] : "check";
  if (mode == "dump") {
    std::string dir = argc > 3 ? argv[3] : ".";
    dump_rs(dir + "/rs_vectors.txt", rng);
    dump_hec(dir + "/hec_vectors.txt", rng);
    dump_keystream(dir + "/keystream_vectors.txt", rng);
    return 0;
  }
  check_rs(rng);
  check_hec(rng);
  for (int width : {32, 64}) {
    check_loopback(width, 0, rng);
    check_loopback(width, unsigned(width) - 1, rng);
    check_loopback(width, unsigned(rng() % unsigned(width)), rng);
  }
  for (int width : {32, 64}) {
    for (unsigned slips : {0u, 1u, unsigned(width) - 1, unsigned(width), unsigned(width) + 1,
                           unsigned(rng() % (3 * unsigned(width)))})
      check_serdes_reset(width, slips, rng);
  }
  check_us_start_ref(rng);
  std::printf("model_selftest: %d failures\n", failures);
  return failures ? 1 : 0;
}
