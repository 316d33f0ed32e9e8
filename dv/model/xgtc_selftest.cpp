#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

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
  if (failures < 30) std::fprintf(stderr, "xgtc_selftest: %s\n", what.c_str());
  ++failures;
}

// independent parser: fields by bit position, HEC by search over every
// pattern of up to two flips for a structure that re-encodes to itself

bool is_codeword(uint64_t structure, unsigned width) {
  const uint64_t field = structure >> 13;
  if (width == 32) return (field >> kShortFieldBits) == 0 && uint64_t(hec32_encode(uint32_t(field))) == structure;
  return hec_encode(field) == structure;
}

struct Search {
  bool valid = false;
  unsigned flips = 0;
  uint64_t field = 0;
};

Search search_decode(uint64_t structure, unsigned width) {
  Search result;
  auto accept = [&](uint64_t candidate, unsigned flips) {
    if (!is_codeword(candidate, width)) return false;
    result = {true, flips, candidate >> 13};
    return true;
  };
  if (accept(structure, 0)) return result;
  for (unsigned i = 0; i < width; ++i) {
    if (accept(structure ^ (uint64_t(1) << i), 1)) return result;
  }
  for (unsigned i = 0; i < width; ++i) {
    for (unsigned j = i + 1; j < width; ++j) {
      if (accept(structure ^ (uint64_t(1) << i) ^ (uint64_t(1) << j), 2)) return result;
    }
  }
  return result;
}

struct ParsedXgem {
  uint32_t offset, pli, port_id, options;
  unsigned key_index;
  bool lf;
  std::vector<uint8_t> sdu;
};

struct Parsed {
  bool hlend_valid = false;
  unsigned bwmap_len = 0, ploam_count = 0;
  std::vector<Allocation> allocations;
  std::vector<bool> allocation_valid;
  std::vector<PloamMessage> ploams;
  std::vector<ParsedXgem> xgem;
  bool lost = false;
};

Parsed simple_parse(const std::vector<uint8_t>& bytes) {
  Parsed parsed;
  BitString bits;
  bits.append_bytes(bytes.data(), bytes.size());
  Search hlend = search_decode(bits.bits(0, 32), 32);
  if (!hlend.valid) return parsed;
  parsed.hlend_valid = true;
  parsed.bwmap_len = unsigned(hlend.field >> 8);
  parsed.ploam_count = unsigned(hlend.field & 0xFF);
  uint64_t byte = 4;
  for (unsigned i = 0; i < parsed.bwmap_len; ++i, byte += 8) {
    Search s = search_decode(bits.bits(byte * 8, 64), 64);
    BitString field;
    field.append(s.field, 51);
    Allocation a;
    a.alloc_id = uint32_t(field.bits(0, 14));
    a.dbru = field.bit(14);
    a.ploamu = field.bit(15);
    a.start_time = uint32_t(field.bits(16, 16));
    a.grant_size = uint32_t(field.bits(32, 16));
    a.fwi = field.bit(48);
    a.profile = unsigned(field.bits(49, 2));
    parsed.allocations.push_back(a);
    parsed.allocation_valid.push_back(s.valid);
  }
  for (unsigned i = 0; i < parsed.ploam_count; ++i, byte += 48) {
    PloamMessage message;
    std::memcpy(message.data(), &bytes[byte], 48);
    parsed.ploams.push_back(message);
  }
  while (bytes.size() - byte >= 8) {
    Search s = search_decode(bits.bits(byte * 8, 64), 64);
    if (!s.valid) {
      parsed.lost = true;
      break;
    }
    BitString field;
    field.append(s.field, 51);
    ParsedXgem x;
    x.offset = uint32_t(byte);
    x.pli = uint32_t(field.bits(0, 14));
    x.key_index = unsigned(field.bits(14, 2));
    x.port_id = uint32_t(field.bits(16, 16));
    x.options = uint32_t(field.bits(32, 18));
    x.lf = field.bit(50);
    const uint64_t end = byte + 8 + ((x.pli + 3) / 4) * 4;
    if (end > bytes.size()) {
      parsed.lost = true;
      break;
    }
    x.sdu.assign(bytes.begin() + long(byte + 8), bytes.begin() + long(byte + 8 + x.pli));
    parsed.xgem.push_back(std::move(x));
    byte = end;
  }
  return parsed;
}

bool same_allocation(const Allocation& a, const Allocation& b) {
  return a.alloc_id == b.alloc_id && a.dbru == b.dbru && a.ploamu == b.ploamu && a.start_time == b.start_time &&
         a.grant_size == b.grant_size && a.fwi == b.fwi && a.profile == b.profile;
}

bool same_header(const XgemHeader& a, const XgemHeader& b) {
  return a.pli == b.pli && a.key_index == b.key_index && a.port_id == b.port_id && a.options == b.options &&
         a.lf == b.lf;
}

OnuConfig default_config() {
  OnuConfig config;
  config.onu_id = 0x123;
  config.onu_id_valid = true;
  config.ports = {{true, 0x1001, false}, {true, 0x1002, true}, {false, 0x1003, false}, {true, 0x2abc, false}};
  config.ploam_depth = 8;
  return config;
}

RandomOptions default_options() {
  RandomOptions options;
  options.onu_id = 0x123;
  options.alloc_ids = {0x123, 0x400, 0x401};
  options.port_ids = {0x1001, 0x1002, 0x1003, 0x2abc};
  return options;
}

// HEC of the shortened code

void check_hec32(std::mt19937_64& rng) {
  for (unsigned n = 0; n < 3000; ++n) {
    const uint32_t field = uint32_t(rng() & ((1u << kShortFieldBits) - 1));
    const uint32_t structure = hec32_encode(field);
    check(search_decode(structure, 32).valid && search_decode(structure, 32).field == field, "hec32: encode");
    const unsigned flips = n % 4;
    uint32_t received = structure;
    while (unsigned(__builtin_popcount(received ^ structure)) < flips) received ^= 1u << (rng() % 32);
    HecResult result = hec32_decode(received);
    if (flips <= 2) {
      check(result.valid && result.field == field && result.flipped == flips,
            "hec32: " + std::to_string(flips) + " flips not corrected");
    } else {
      check(!result.valid, "hec32: three flips accepted");
    }
  }
  // one flip away from a codeword of the full code with a bit in the shortened part
  for (unsigned bit = kShortFieldBits; bit < 51; ++bit) {
    const uint32_t received = uint32_t(hec_encode(uint64_t(1) << bit));
    check(!hec32_decode(received).valid, "hec32: correction in the shortened bits accepted");
    check(!search_decode(received, 32).valid, "hec32: search finds a codeword near a shortened-part correction");
  }
}

// builder against the independent parser

void check_builder(std::mt19937_64& rng) {
  RandomOptions options = default_options();
  options.three_flips = false;
  options.random_padding = true;
  for (unsigned n = 0; n < 12; ++n) {
    options.max_allocs = n == 11 ? 2047 : 40;
    options.max_ploams = n == 10 ? 255 : 4;
    XgtcFrameSpec spec = random_frame(rng, options);
    XgtcFrame frame = build_frame(spec);
    const std::string tag = "builder " + std::to_string(n) + ": ";
    check(frame.bytes.size() == kXgtcBytes, tag + "size");
    Parsed parsed = simple_parse(frame.bytes);
    check(parsed.hlend_valid && parsed.bwmap_len == spec.bwmap.size() && parsed.ploam_count == spec.ploams.size(),
          tag + "HLend");
    for (size_t i = 0; i < parsed.allocations.size() && i < spec.bwmap.size(); ++i) {
      check(parsed.allocation_valid[i] && same_allocation(parsed.allocations[i], spec.bwmap[i]),
            tag + "allocation " + std::to_string(i));
    }
    check(parsed.ploams == spec.ploams, tag + "PLOAM messages");
    check(!parsed.lost, tag + "delineation lost");
    check(parsed.xgem.size() == frame.xgem.size(), tag + "XGEM frame count");
    for (size_t i = 0; i < parsed.xgem.size() && i < frame.xgem.size(); ++i) {
      const ParsedXgem& p = parsed.xgem[i];
      const PlacedXgem& x = frame.xgem[i];
      XgemHeader h{p.pli, p.key_index, p.port_id, p.options, p.lf};
      check(p.offset == x.offset && same_header(h, x.header) && p.sdu == x.sdu, tag + "XGEM frame " + std::to_string(i));
    }
    // the last frame ends at the remainder
    if (!frame.xgem.empty()) {
      const PlacedXgem& last = frame.xgem.back();
      check(last.offset + 8 + padded(last.header.pli) + spec.remainder == kXgtcBytes, tag + "remainder");
    }
  }
}

// predictor against what the OLT meant, over clean deliveries

void compare_intended(const FramePrediction& got, const XgtcFrame& frame, const XgtcFrameSpec& spec,
                      const OnuConfig& config, const std::string& tag) {
  Intended want = intended(frame, spec, config);
  check(got.events == want.events, tag + "events " + got.events.describe() + " want " + want.events.describe());
  check(got.xgem.size() == want.delivered.size(), tag + "delivered count");
  for (size_t i = 0; i < got.xgem.size() && i < want.delivered.size(); ++i) {
    const XgemRx& rx = got.xgem[i];
    const PlacedXgem& tx = *want.delivered[i];
    bool omci = false;
    for (const PortEntry& entry : config.ports) omci = omci || (entry.valid && entry.port_id == tx.header.port_id && entry.omci);
    check(same_header(rx.header, tx.header) && rx.payload == tx.sdu && rx.hdr_word == tx.offset / 4 && !rx.errored &&
              !rx.truncated && rx.omci == omci && rx.sfc == got.sfc,
          tag + "XGEM frame " + std::to_string(i));
  }
}

void check_random(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  config.ploam_depth = 1000;
  OnuPredictor predictor(config);
  RandomOptions options = default_options();
  EventCounts sum;
  for (unsigned n = 0; n < 150; ++n) {
    options.header_flip_rate = n % 3 == 0 ? 0.0 : 0.02;
    options.max_sdu = n % 4 == 0 ? 16383 : 1500;
    XgtcFrameSpec spec = random_frame(rng, options);
    XgtcFrame frame = build_frame(spec);
    FramePrediction got = predictor.frame(clean_delivery(frame.bytes, n));
    compare_intended(got, frame, spec, config, "random " + std::to_string(n) + ": ");
    sum += got.events;
  }
  // the random mix reached every outcome it is meant to
  check(sum.frame_delivered > 1000 && sum.frame_idle > 100 && sum.frame_other_port > 100 && sum.hdr_corrected > 10 &&
            sum.loss_hec > 2 && sum.ploam_received > 50,
        "random: mix too narrow: " + sum.describe());
}

// random uncorrectable codewords and truncation, against the sender's view

void check_random_errors(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  config.ploam_depth = 100000;
  OnuPredictor predictor(config);
  RandomOptions options = default_options();
  options.header_flip_rate = 0.01;
  unsigned truncated_open = 0, errored_frames = 0, lost_errored = 0;
  for (unsigned n = 0; n < 400; ++n) {
    const std::string tag = "random errors " + std::to_string(n) + ": ";
    XgtcFrameSpec spec = random_frame(rng, options);
    XgtcFrame frame = build_frame(spec);
    DeliveredFrame delivered = clean_delivery(frame.bytes, n);
    const unsigned flagged = unsigned(rng() % 4);
    for (unsigned i = 0; i < flagged; ++i) delivered.uncorrectable[n % 10 == 0 ? 0 : 1 + rng() % (kCodewords - 1)] = 1;
    if (rng() % 3 == 0) {
      const unsigned kept = 1 + unsigned(rng() % (kCodewords - 1));
      delivered.bytes.resize(kept * kRsK);
      delivered.uncorrectable.resize(kept);
      delivered.truncated = true;
    }
    const uint32_t cut = uint32_t(delivered.bytes.size());
    auto bad = [&](uint32_t first, uint32_t count) {
      for (uint32_t i = first; i < first + count; ++i) {
        if (delivered.uncorrectable[i / kRsK]) return true;
      }
      return false;
    };
    FramePrediction got = predictor.frame(delivered);

    if (__builtin_popcount(spec.hlend_flip) == 3 || delivered.uncorrectable[0]) {
      check(!got.accepted && got.events.hlend_fail == 1, tag + "frame kept");
      continue;
    }
    check(got.accepted, tag + "frame dropped");

    // PLOAM messages addressed here, in order, with their marks
    size_t next = 0;
    for (size_t m = 0; m < spec.ploams.size(); ++m) {
      const uint32_t start = header_bytes(unsigned(spec.bwmap.size()), unsigned(m));
      if (start >= cut) break;
      const uint32_t arrived = std::min<uint32_t>(kPloamBytes, cut - start);
      const uint32_t onu_id = ploam_onu_id(spec.ploams[m].data());
      if (onu_id != kOnuIdBroadcast && onu_id != config.onu_id) continue;
      const bool errored = arrived < kPloamBytes || bad(start, arrived);
      check(next < got.ploams.size() && got.ploams[next].errored == errored &&
                std::equal(got.ploams[next].bytes.begin(), got.ploams[next].bytes.begin() + arrived,
                           spec.ploams[m].begin()),
            tag + "PLOAM message " + std::to_string(m));
      ++next;
    }
    check(next == got.ploams.size(), tag + "PLOAM count");

    // XGEM frames
    size_t index = 0;
    Loss loss = Loss::kNone;
    for (const PlacedXgem& x : frame.xgem) {
      if (x.offset + kXgemHeaderBytes > cut) break;
      if (bad(x.offset, kXgemHeaderBytes)) {
        loss = Loss::kErrored;
        break;
      }
      if (__builtin_popcountll(x.flip) == 3) {
        loss = Loss::kHec;
        break;
      }
      bool enabled = false;
      for (const PortEntry& entry : config.ports) enabled = enabled || (entry.valid && entry.port_id == x.header.port_id);
      if (x.header.port_id == kPortIdle || !enabled) continue;
      const uint32_t first = x.offset + kXgemHeaderBytes;
      const uint32_t arrived = std::min(x.header.pli, cut - first);
      const bool truncated = arrived < x.header.pli;
      const bool errored = truncated || bad(first, arrived);
      truncated_open += truncated;
      errored_frames += errored;
      const bool same = index < got.xgem.size() && same_header(got.xgem[index].header, x.header) &&
                        got.xgem[index].errored == errored && got.xgem[index].truncated == truncated &&
                        got.xgem[index].payload.size() == arrived &&
                        std::equal(got.xgem[index].payload.begin(), got.xgem[index].payload.end(), x.sdu.begin());
      check(same, tag + "XGEM frame " + std::to_string(index));
      ++index;
    }
    lost_errored += loss == Loss::kErrored;
    check(index == got.xgem.size() && got.loss == loss, tag + "delivered count or loss");
  }
  check(truncated_open > 5 && errored_frames > 40 && lost_errored > 10,
        "random errors: too few cases " + std::to_string(truncated_open) + " " + std::to_string(errored_frames) + " " +
            std::to_string(lost_errored));
}

// directed cases

XgemSpec xgem_frame(uint32_t port_id, uint32_t length, std::mt19937_64& rng) {
  XgemSpec x;
  x.header.port_id = port_id;
  x.header.key_index = unsigned(rng() % 4);
  x.header.options = uint32_t(rng() % (1u << 18));
  x.header.lf = rng() & 1;
  x.sdu.resize(length);
  for (uint8_t& byte : x.sdu) byte = uint8_t(rng());
  return x;
}

uint64_t flips(std::mt19937_64& rng, unsigned count, unsigned width = 64) {
  uint64_t mask = 0;
  while (unsigned(__builtin_popcountll(mask)) < count) mask |= uint64_t(1) << (rng() % width);
  return mask;
}

void check_hlend(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  for (unsigned count = 0; count <= 3; ++count) {
    OnuPredictor predictor(config);
    XgtcFrameSpec spec;
    spec.bwmap.resize(3);
    spec.ploams.push_back(random_ploam(rng, config.onu_id));
    spec.xgem.push_back(xgem_frame(0x1001, 100, rng));
    spec.hlend_flip = uint32_t(flips(rng, count, 32));
    XgtcFrame frame = build_frame(spec);
    FramePrediction got = predictor.frame(clean_delivery(frame.bytes, 7));
    const std::string tag = "HLend " + std::to_string(count) + " flips: ";
    if (count < 3) {
      check(got.accepted && got.bwmap_len == 3 && got.ploam_count == 1 && got.events.hlend_corrected == (count ? 1u : 0u),
            tag + "not accepted");
      check(got.units.size() == 3 + 6 && got.xgem.size() == 1 && predictor.ploam_count() == 1, tag + "contents");
    } else {
      check(!got.accepted && got.events.hlend_fail == 1 && got.units.empty() && got.xgem.empty() &&
                predictor.ploam_count() == 0,
            tag + "frame not dropped");
    }
  }
}

void check_headers(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  for (unsigned count = 0; count <= 3; ++count) {
    OnuPredictor predictor(config);
    XgtcFrameSpec spec;
    for (unsigned i = 0; i < 10; ++i) spec.xgem.push_back(xgem_frame(0x1002, 40 + i, rng));
    spec.xgem[4].flip = flips(rng, count);
    XgtcFrame frame = build_frame(spec);
    FramePrediction got = predictor.frame(clean_delivery(frame.bytes, 9));
    const std::string tag = "XGEM header " + std::to_string(count) + " flips: ";
    if (count < 3) {
      check(got.xgem.size() == 10 && got.events.hdr_corrected == (count ? 1u : 0u) && got.loss == Loss::kNone,
            tag + "not corrected");
    } else {
      check(got.xgem.size() == 4 && got.events.loss_hec == 1 && got.loss == Loss::kHec &&
                got.loss_word == frame.xgem[4].offset / 4 && got.events.frame_idle == 0,
            tag + "delineation kept");
    }
    compare_intended(got, frame, spec, config, tag);
  }

  // PLI past the payload by its padding alone, at the last listed frame
  {
    OnuPredictor predictor(config);
    XgtcFrameSpec spec;
    for (unsigned i = 0; i < 8; ++i) spec.xgem.push_back(xgem_frame(0x1001, 16000, rng));
    for (unsigned i = 0; i < 3; ++i) spec.xgem.push_back(xgem_frame(0x1001, 16, rng));
    spec.xgem.push_back(xgem_frame(0x1001, 16, rng));
    spec.fill = Fill::kZeros;
    const uint32_t start = 4 + 8 * 16008 + 3 * 24;
    spec.xgem.back().pli_override = int(kXgtcBytes - start - 8 + 1);
    XgtcFrame frame = build_frame(spec);
    check(frame.xgem.back().offset == start, "PLI past the payload: placement");
    FramePrediction got = predictor.frame(clean_delivery(frame.bytes, 1));
    check(got.xgem.size() == 11 && got.events.loss_pli == 1 && got.loss == Loss::kPli &&
              got.loss_word == start / 4,
          "PLI past the payload");
    compare_intended(got, frame, spec, config, "PLI past the payload: ");
  }

  // back-to-back minimum frames to the end of the payload, no remainder
  {
    OnuPredictor predictor(config);
    XgtcFrameSpec spec;
    uint32_t used = 4;
    unsigned count = 0;
    while (kXgtcBytes - used >= 16) {
      uint32_t length = uint32_t(rng() % 5);
      if (kXgtcBytes - used - (8 + padded(length)) == 4) length = 0;
      spec.xgem.push_back(xgem_frame(count % 2 ? 0x1001 : 0x2abc, length, rng));
      used += 8 + padded(length);
      ++count;
    }
    spec.remainder = kXgtcBytes - used == 4 ? 4 : 0;
    XgtcFrame frame = build_frame(spec);
    FramePrediction got = predictor.frame(clean_delivery(frame.bytes, 2));
    check(got.xgem.size() >= count && got.events.frame_delivered >= count && got.loss == Loss::kNone,
          "minimum frames: " + std::to_string(got.xgem.size()) + " of " + std::to_string(count));
    compare_intended(got, frame, spec, config, "minimum frames: ");
  }

  // remainder of 4 bytes and of none
  for (uint32_t remainder : {0u, 4u}) {
    OnuPredictor predictor(config);
    XgtcFrameSpec spec;
    spec.xgem.push_back(xgem_frame(0x1001, 5, rng));
    spec.remainder = remainder;
    XgtcFrame frame = build_frame(spec);
    FramePrediction got = predictor.frame(clean_delivery(frame.bytes, 3));
    check(got.loss == Loss::kNone && got.xgem.size() == 1, "remainder " + std::to_string(remainder));
  }
}

void check_uncorrectable(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  XgtcFrameSpec spec;
  spec.bwmap.resize(30);
  for (unsigned i = 0; i < 2; ++i) spec.ploams.push_back(random_ploam(rng, config.onu_id));
  for (unsigned i = 0; i < 60; ++i) spec.xgem.push_back(xgem_frame(0x1001, 100, rng));
  XgtcFrame frame = build_frame(spec);

  // codeword 0 holds the HLend, which then cannot be trusted even as a codeword
  {
    OnuPredictor predictor(config);
    DeliveredFrame delivered = clean_delivery(frame.bytes, 5);
    delivered.uncorrectable[0] = 1;
    FramePrediction got = predictor.frame(delivered);
    check(!got.accepted && got.events.hlend_fail == 1 && got.units.empty() && got.ploams.empty() && got.xgem.empty(),
          "uncorrectable: codeword 0 did not drop the frame");
  }

  // codeword 1 holds allocations 26 to 29, both PLOAM messages (bytes 244 to
  // 339) and the first XGEM header
  {
    OnuPredictor predictor(config);
    DeliveredFrame delivered = clean_delivery(frame.bytes, 5);
    delivered.uncorrectable[1] = 1;
    FramePrediction got = predictor.frame(delivered);
    check(got.ploams.size() == 2 && got.ploams[0].errored && got.ploams[1].errored && got.events.ploam_errored == 2 &&
              got.events.ploam_received == 2,
          "uncorrectable: PLOAM errored marks");
    bool marks = got.units.size() == 30 + 12;
    for (size_t i = 0; marks && i < got.units.size(); ++i) marks = got.units[i].errored == (i >= 26);
    check(marks, "uncorrectable: unit errored marks");
    check(got.events.loss_errored == 1 && got.xgem.empty(), "uncorrectable: header in codeword 1 kept delineation");
  }

  // the codeword that holds a header ends delineation there, even though it decodes
  const PlacedXgem& target = frame.xgem[20];
  {
    OnuPredictor predictor(config);
    DeliveredFrame delivered = clean_delivery(frame.bytes, 5);
    delivered.uncorrectable[target.offset / kRsK] = 1;
    FramePrediction got = predictor.frame(delivered);
    size_t expected = 0;
    while (frame.xgem[expected].offset + 8 + 100 <= (target.offset / kRsK) * kRsK) ++expected;
    check(got.events.loss_errored == 1 && got.loss == Loss::kErrored, "uncorrectable: header not lost");
    size_t first_lost = 0;
    while ((frame.xgem[first_lost].offset + 7) / kRsK < target.offset / kRsK) ++first_lost;
    check(got.xgem.size() == first_lost, "uncorrectable: delivered before loss " + std::to_string(got.xgem.size()));
    for (size_t i = 0; i < got.xgem.size(); ++i) {
      check(got.xgem[i].errored == (i >= expected), "uncorrectable: errored mark of frame " + std::to_string(i));
    }
    check(got.events.frame_errored == first_lost - expected, "uncorrectable: XGEM_ERRORED count");
  }

  // a codeword inside one payload only marks that frame
  {
    XgtcFrameSpec big;
    big.xgem.push_back(xgem_frame(0x1001, 100, rng));
    big.xgem.push_back(xgem_frame(0x1002, 2000, rng));
    big.xgem.push_back(xgem_frame(0x1001, 100, rng));
    XgtcFrame built = build_frame(big);
    OnuPredictor predictor(config);
    DeliveredFrame delivered = clean_delivery(built.bytes, 5);
    delivered.uncorrectable[(built.xgem[1].offset + 1000) / kRsK] = 1;
    FramePrediction got = predictor.frame(delivered);
    check(got.xgem.size() == 3 && !got.xgem[0].errored && got.xgem[1].errored && !got.xgem[2].errored &&
              got.events.frame_errored == 1 && got.loss == Loss::kNone,
          "uncorrectable: payload codeword");
  }
}

void check_ploam(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  config.ploam_depth = 2;
  XgtcFrameSpec spec;
  spec.ploams.push_back(random_ploam(rng, 0x123));
  spec.ploams.push_back(random_ploam(rng, 0x124));
  spec.ploams.push_back(random_ploam(rng, kOnuIdBroadcast));
  spec.ploams.push_back(random_ploam(rng, 0x123));
  spec.ploams[0][0] |= 0xFC;  // the reserved bits above the ONU-ID take no part
  XgtcFrame frame = build_frame(spec);

  OnuPredictor predictor(config);
  FramePrediction got = predictor.frame(clean_delivery(frame.bytes, 0x7123456789ABCull));
  check(got.ploams.size() == 3 && got.events.ploam_received == 2 && got.events.ploam_dropped_full == 1,
        "PLOAM: match and full FIFO " + got.events.describe());
  check(predictor.ploam_count() == 2 && predictor.ploam_head() &&
            predictor.ploam_head()->bytes == spec.ploams[0],
        "PLOAM: head message");
  if (predictor.ploam_head()) {
    auto words = predictor.ploam_head()->window_words();
    check(words[0] == (uint32_t(spec.ploams[0][0]) << 24 | uint32_t(spec.ploams[0][1]) << 16 |
                       uint32_t(spec.ploams[0][2]) << 8 | spec.ploams[0][3]) &&
              words[12] == 0x71234u && words[13] == 0x56789ABCu,
          "PLOAM: window words");
  }
  predictor.ploam_pop();
  check(predictor.ploam_head() && predictor.ploam_head()->bytes == spec.ploams[2], "PLOAM: second head");
  predictor.ploam_pop();
  predictor.ploam_pop();
  check(predictor.ploam_count() == 0 && !predictor.ploam_head(), "PLOAM: pop on empty");

  // unassigned: broadcast only
  config.onu_id_valid = false;
  config.ploam_depth = 8;
  OnuPredictor unassigned(config);
  got = unassigned.frame(clean_delivery(frame.bytes, 1));
  check(got.ploams.size() == 1 && unassigned.ploam_count() == 1, "PLOAM: unassigned ONU-ID");
}

// truncation after whole codewords, in the header and in the payload

void check_truncation(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  XgtcFrameSpec spec;
  spec.bwmap.resize(20);
  for (unsigned i = 0; i < 8; ++i) spec.ploams.push_back(random_ploam(rng, kOnuIdBroadcast));
  for (unsigned i = 0; i < 400; ++i) spec.xgem.push_back(xgem_frame(0x1001, uint32_t(rng() % 300), rng));
  XgtcFrame frame = build_frame(spec);
  const uint32_t header = header_bytes(20, 8);  // 548: codeword 2 holds the header's end

  for (unsigned codewords : {1u, 2u, 3u, 40u, 41u, 200u}) {
    OnuPredictor predictor(config);
    DeliveredFrame delivered = clean_delivery(frame.bytes, 4);
    delivered.bytes.resize(codewords * kRsK);
    delivered.uncorrectable.resize(codewords);
    delivered.truncated = true;
    FramePrediction got = predictor.frame(delivered);
    const uint32_t cut = codewords * kRsK;
    const std::string tag = "truncated after " + std::to_string(codewords) + " codewords: ";
    check(got.accepted, tag + "dropped");
    if (cut < header) {
      check(!got.units.empty() && got.units.back().last && got.units.back().errored, tag + "no closing unit");
      uint64_t first_word = 0;
      for (uint32_t i = cut - 4; i < cut; ++i) first_word = (first_word << 8) | frame.bytes[i];
      check(!got.units.empty() && got.units.back().data == first_word << 32, tag + "closing unit data");
      const unsigned whole = (cut - 4) / 8;
      check(got.units.size() == whole + 1, tag + "unit count");
      check(got.xgem.empty() && got.events.frame_delivered == 0, tag + "payload from a cut header");
      if (cut > header_bytes(20, 0)) {
        const PloamRx& last = got.ploams.back();
        const uint32_t start = header_bytes(20, unsigned(got.ploams.size() - 1));
        bool zeros = true;
        for (uint32_t i = cut - start; i < kPloamBytes; ++i) zeros = zeros && last.bytes[i] == 0;
        check(last.cut && last.errored && last.kept && last.received_bytes == cut - start && zeros &&
                  std::equal(last.bytes.begin(), last.bytes.begin() + (cut - start), frame.bytes.begin() + start),
              tag + "cut PLOAM message");
      }
      continue;
    }
    // every frame wholly before the cut, then the open one cut and errored
    size_t whole = 0;
    while (whole < frame.xgem.size() && frame.xgem[whole].offset + 8 + frame.xgem[whole].header.pli <= cut) ++whole;
    const bool open = whole < frame.xgem.size() && frame.xgem[whole].offset + 8 <= cut &&
                      frame.xgem[whole].header.pli > 0;
    check(got.xgem.size() == whole + (open ? 1 : 0), tag + "delivered count");
    for (size_t i = 0; i < whole && i < got.xgem.size(); ++i) {
      check(!got.xgem[i].errored && got.xgem[i].payload == frame.xgem[i].sdu, tag + "frame before the cut");
    }
    if (open && got.xgem.size() == whole + 1) {
      const XgemRx& last = got.xgem.back();
      const uint32_t first = frame.xgem[whole].offset + 8;
      check(last.truncated && last.errored && last.payload.size() == cut - first &&
                std::equal(last.payload.begin(), last.payload.end(), frame.xgem[whole].sdu.begin()),
            tag + "open frame");
      auto beats = last.beats(64, true);
      check(!beats.empty() && beats.back().last, tag + "open frame has no last beat");
    }
  }
}

void check_beats() {
  for (int width : {32, 64}) {
    const unsigned lanes = unsigned(width / 8);
    for (uint32_t length = 0; length <= 20; ++length) {
      XgemRx x;
      for (uint32_t i = 0; i < length; ++i) x.payload.push_back(uint8_t(i + 1));
      auto beats = x.beats(width, true);
      const size_t expected = length == 0 ? 1 : (length + lanes - 1) / lanes;
      check(beats.size() == expected, "beats: count");
      if (beats.empty()) continue;
      const unsigned valid = length == 0 ? 0 : length - unsigned(beats.size() - 1) * lanes;
      uint32_t keep = 0;
      for (unsigned i = 0; i < valid; ++i) keep |= 1u << (lanes - 1 - i);
      check(beats.back().last && beats.back().keep == keep, "beats: last keep");
      if (length) check(uint8_t(beats.front().data >> (width - 8)) == 1, "beats: first byte on top");
      for (size_t i = 0; i + 1 < beats.size(); ++i) {
        check(!beats[i].last && beats[i].keep == (1u << lanes) - 1, "beats: inner keep");
      }
      check(!x.beats(width, false).empty() || length == 0, "beats: without the zero beat");
    }
  }
}

// table lookup, counter registers and interrupt bits

void check_registers(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  config.ports = {{true, 0xFFFF, false}, {false, 0x0042, true}, {true, 0x0042, false}, {true, 0x0042, true}};
  XgtcFrameSpec spec;
  spec.xgem.push_back(xgem_frame(0x0042, 9, rng));
  spec.xgem.push_back(xgem_frame(0x0043, 9, rng));
  spec.xgem.push_back(xgem_frame(0xFFFF, 9, rng));
  spec.xgem.push_back(xgem_frame(0x0042, 9, rng));
  spec.xgem.back().flip = flips(rng, 3);
  XgtcFrame frame = build_frame(spec);
  config.omci_any_match = false;
  OnuPredictor lowest(config);
  FramePrediction got = lowest.frame(clean_delivery(frame.bytes, 3));
  check(got.xgem.size() == 1 && !got.xgem[0].omci, "registers: the lowest valid entry decides");
  config.omci_any_match = true;
  OnuPredictor predictor(config);
  got = predictor.frame(clean_delivery(frame.bytes, 3));
  check(got.xgem.size() == 1 && got.xgem[0].omci && got.events.frame_idle == 1, "registers: OMCI from any entry");
  const auto counters = counter_registers(predictor.totals());
  check(counters[0] == 1 && counters[13] == 1 && counters[16] == 1 && counters[18] == 1 && counters[15] == 1,
        "registers: counter order");
  check(irq_bits(predictor.totals()) == (1u << 9), "registers: interrupt bits");
}

// the stream scoreboard accepts the predicted beats and catches changed ones

void check_stream(std::mt19937_64& rng) {
  OnuConfig config = default_config();
  FramePrediction got;
  // a cut that falls inside a payload
  for (unsigned attempt = 0; attempt < 100 && (got.xgem.empty() || got.xgem.back().payload.empty() ||
                                               !got.xgem.back().truncated); ++attempt) {
    XgtcFrameSpec spec;
    for (unsigned i = 0; i < 201; ++i) {
      spec.xgem.push_back(xgem_frame(i % 2 ? 0x1001 : 0x1002, i == 40 ? 1000 : uint32_t(rng() % 70), rng));
    }
    XgtcFrame frame = build_frame(spec);
    OnuPredictor predictor(config);
    DeliveredFrame delivered = clean_delivery(frame.bytes, 11);
    // one codeword inside the long frame, so its errored mark rises mid-frame
    delivered.uncorrectable[(frame.xgem[40].offset + 8 + 500) / kRsK] = 1;
    delivered.bytes.resize(40 * kRsK);
    delivered.uncorrectable.resize(40);
    delivered.truncated = true;
    got = predictor.frame(delivered);
  }
  check(!got.xgem.empty() && got.xgem.back().truncated && !got.xgem.back().payload.empty(),
        "stream: no truncated frame to check");
  bool rising = false;
  for (const XgemRx& x : got.xgem) rising = rising || (x.first_errored > 64 && x.first_errored < x.payload.size());
  check(rising, "stream: no frame whose errored mark rises mid-frame");

  for (int width : {32, 64}) {
    for (const XgemRx& x : got.xgem) {
      if (x.truncated || x.first_errored >= x.payload.size()) continue;
      std::vector<XgemBeat> beats = x.beats(width, true);
      size_t first = 0;
      while (first < beats.size() && !beats[first].errored) ++first;
      bool held = true;
      for (size_t i = first; i < beats.size(); ++i) held = held && beats[i].errored;
      check(first == x.first_errored / unsigned(width / 8) && held, "stream: errored mark of the beats");
    }
    for (unsigned change = 0; change < 7; ++change) {
      XgemStreamChecker checker(width, true);
      checker.expect(got);
      const size_t victim = 3 + rng() % 10;
      size_t sent = 0;
      for (size_t k = 0; k < got.xgem.size(); ++k) {
        if (change == 5 && k == victim) continue;  // a frame goes missing
        XgemUser user = user_of(got.xgem[k]);
        if (change == 3 && k == victim) user.hdr_word ^= 1;
        std::vector<XgemBeat> beats = got.xgem[k].beats(width, true);
        if (k == victim && change == 1) beats.front().data ^= uint64_t(1) << (width - 1);
        if (k == victim && change == 2) beats.back().keep = beats.back().keep ? 0 : 1;
        if (k + 1 == got.xgem.size() && change == 4) {
          beats.back().last = false;
          beats.back().errored = got.xgem[k].errored_by(uint32_t(got.xgem[k].payload.size()));
          beats.push_back({0, 0, true, true});  // a truncated frame may end on an empty beat
        }
        for (XgemBeat& beat : beats) {
          // bytes outside TKEEP are not compared
          if (change == 6) beat.data |= (beat.keep & 1) ? 0 : 0xFF;
          user.errored = beat.errored;
          checker.beat(beat.data, beat.keep, beat.last, user);
        }
        ++sent;
      }
      checker.finish();
      const bool caught = !checker.errors().empty();
      // change 6 sets bytes outside TKEEP, which must be 0
      bool partial = false;
      for (const XgemRx& x : got.xgem) partial = partial || x.payload.size() % unsigned(width / 8) != 0 || x.payload.empty();
      const bool should = change >= 1 && change <= 3 ? got.xgem[victim].payload.size() > 0 || change == 3
                                                      : change == 5 || (change == 6 && partial);
      if (change == 2 && got.xgem[victim].payload.empty()) continue;
      check(caught == should, "stream W=" + std::to_string(width) + ": change " + std::to_string(change) +
                                  (caught ? " flagged: " + checker.errors().front() : " not flagged"));
    }
  }
}

// through the PHY model with random bit errors: a lead frame for sync, clean
// frames, a frame with uncorrectable codewords and correctable ones, and a
// frame truncated by signal loss

void check_phy(int width, std::mt19937_64& rng) {
  const std::string tag = "phy W=" + std::to_string(width) + ": ";
  LineStream line(rng());
  line.add_noise(3000 + rng() % 64);
  RandomOptions options = default_options();
  options.three_flips = false;
  std::vector<XgtcFrameSpec> specs;
  std::vector<XgtcFrame> frames;
  const unsigned count = 5;
  const uint64_t first_sfc = 1000;
  const unsigned bad_cw = 300;
  for (unsigned i = 0; i < count; ++i) {
    specs.push_back(random_frame(rng, options));
    frames.push_back(build_frame(specs.back()));
    FrameSpec spec;
    spec.sfc = first_sfc + i;
    spec.ponid = 0x55AA;
    if (i == 2) {
      for (unsigned cw = 0; cw < kCodewords; ++cw) {
        auto errors = random_symbol_errors(line.rng(), cw, cw == bad_cw || cw == bad_cw + 1 ? 24 : cw % 7);
        spec.errors.insert(spec.errors.end(), errors.begin(), errors.end());
      }
    }
    add_xgtc_frame(line, spec, frames.back().bytes);
  }

  Serdes serdes(line, width, unsigned(rng() % unsigned(width)), rng());
  Predictor phy(width);
  serdes.set_bit_error_rate(2e-5);
  serdes.start();
  // the signal goes in frame 4, 100 codewords and a bit in
  const uint64_t loss_bit = line.frames()[4].line_bit + kPsbdBits + 100 * kCodewordBits + 77;
  serdes.add_loss(serdes.word_of(loss_bit), 200, Serdes::Loss::kSdLow);
  uint64_t cycle = 0;
  while (!serdes.exhausted()) phy.push(serdes.next(cycle++));
  phy.finish();

  // the same frames collected beat by beat, as a harness sees the PHY's port
  std::vector<DeliveredFrame> collected;
  BeatCollector collector(width);
  for (const PredictedCodeword& codeword : phy.codewords()) {
    for (unsigned word = 0; word < kRsK * 8 / unsigned(width); ++word) {
      const PredictedBeat beat = beat_of(codeword, word, width);
      if (collector.beat(beat.data, beat.last, beat)) collected.push_back(collector.frame());
    }
  }
  std::vector<DeliveredFrame> delivered = take_frames(phy.codewords());
  bool same = collected.size() == delivered.size();
  for (size_t i = 0; same && i < delivered.size(); ++i) {
    same = collected[i].sfc == delivered[i].sfc && collected[i].bytes == delivered[i].bytes &&
           collected[i].uncorrectable == delivered[i].uncorrectable && collected[i].truncated == delivered[i].truncated;
  }
  check(same, tag + "frames collected from beats differ from the codewords");
  check(delivered.size() == count - 1, tag + "delivered frames " + std::to_string(delivered.size()));
  if (delivered.size() != count - 1) return;

  OnuConfig config = default_config();
  config.ploam_depth = 1000;
  OnuPredictor predictor(config);
  OnuPredictor reference(config);
  for (unsigned i = 0; i < delivered.size(); ++i) {
    const DeliveredFrame& d = delivered[i];
    const XgtcFrame& sent = frames[i + 1];
    const std::string at = tag + "frame " + std::to_string(i + 1) + ": ";
    check(d.sfc == first_sfc + i + 1, at + "SFC");
    bool match = true;
    unsigned flagged = 0;
    for (unsigned cw = 0; cw < d.uncorrectable.size(); ++cw) {
      if (d.uncorrectable[cw]) {
        ++flagged;
        continue;
      }
      match = match && std::memcmp(&d.bytes[cw * kRsK], &sent.bytes[cw * kRsK], kRsK) == 0;
    }
    check(match, at + "delivered bytes differ from the XGTC frame");
    FramePrediction got = predictor.frame(d);

    // the same bytes as sent, with the PHY's flags and cut, give the same outcome
    DeliveredFrame clean = clean_delivery(sent.bytes, d.sfc);
    clean.bytes.resize(d.bytes.size());
    clean.uncorrectable = d.uncorrectable;
    clean.truncated = d.truncated;
    FramePrediction want = reference.frame(clean);
    check(got.events == want.events, at + "events differ from the clean bytes: " + got.events.describe());
    check(got.xgem.size() == want.xgem.size(), at + "delivered count differs from the clean bytes");
    for (size_t k = 0; k < got.xgem.size() && k < want.xgem.size(); ++k) {
      check(same_header(got.xgem[k].header, want.xgem[k].header) && got.xgem[k].errored == want.xgem[k].errored &&
                (got.xgem[k].errored || got.xgem[k].payload == want.xgem[k].payload),
            at + "XGEM frame " + std::to_string(k));
    }

    if (i + 1 == 2) {
      check(flagged == 2 && d.uncorrectable[bad_cw] && d.uncorrectable[bad_cw + 1], at + "uncorrectable codewords");
    } else if (i + 1 == 4) {
      check(d.truncated && d.bytes.size() == 100 * kRsK, at + "truncation at codeword 100");
    } else {
      check(!d.truncated && flagged == 0, at + "clean frame");
      compare_intended(got, sent, specs[i + 1], config, at);
    }
  }
}

// vectors for the galois check

void dump_hec(const std::string& path, std::mt19937_64& rng) {
  FILE* out = std::fopen(path.c_str(), "w");
  if (!out) std::exit(2);
  auto flipped = [&rng](uint64_t value, unsigned width, unsigned count) {
    return value ^ flips(rng, count, width);
  };
  for (unsigned n = 0; n < 400; ++n) {
    const unsigned bwmap_len = n == 0 ? 0 : n == 1 ? 2047 : unsigned(rng() % 2048);
    const unsigned ploam_count = n == 0 ? 0 : n == 1 ? 255 : unsigned(rng() % 256);
    const uint32_t hlend = hec32_encode(hlend_field(bwmap_len, ploam_count));
    std::fprintf(out, "H %u %u %08x\n", bwmap_len, ploam_count, hlend);
    const uint32_t onu_id = uint32_t(rng() % 1024), ind = uint32_t(rng() % 512);
    std::fprintf(out, "U %u %u %08x\n", onu_id, ind, hec32_encode(us_header_field(onu_id, ind)));

    Allocation a;
    a.alloc_id = uint32_t(rng() % (1u << 14));
    a.dbru = rng() & 1;
    a.ploamu = rng() & 1;
    a.start_time = uint32_t(rng() % 65536);
    a.grant_size = uint32_t(rng() % 65536);
    a.fwi = rng() & 1;
    a.profile = unsigned(rng() % 4);
    const uint64_t alloc = hec_encode(allocation_field(a));
    std::fprintf(out, "A %u %d %d %u %u %d %u %016llx\n", a.alloc_id, a.dbru, a.ploamu, a.start_time, a.grant_size,
                 a.fwi, a.profile, (unsigned long long)alloc);
    check(same_allocation(allocation_of(allocation_field(a)), a), "allocation field round trip");

    XgemHeader h;
    h.pli = uint32_t(rng() % 16384);
    h.key_index = unsigned(rng() % 4);
    h.port_id = uint32_t(rng() % 65536);
    h.options = uint32_t(rng() % (1u << 18));
    h.lf = rng() & 1;
    const uint64_t header = hec_encode(xgem_field(h));
    std::fprintf(out, "X %u %u %u %u %d %016llx\n", h.pli, h.key_index, h.port_id, h.options, h.lf,
                 (unsigned long long)header);
    check(same_header(xgem_header_of(xgem_field(h)), h), "XGEM header field round trip");

    const unsigned count = n % 5;
    const uint32_t received32 = uint32_t(flipped(hlend, 32, count));
    const HecResult r32 = hec32_decode(received32);
    std::fprintf(out, "S %08x %d %05llx\n", received32, r32.valid ? 1 : 0, (unsigned long long)r32.field);
    const uint64_t received64 = flipped(header, 64, count);
    const HecResult r64 = hec_decode(received64);
    std::fprintf(out, "L %016llx %d %013llx\n", (unsigned long long)received64, r64.valid ? 1 : 0,
                 (unsigned long long)r64.field);
  }
  // words one flip from a full-code codeword with a bit in the shortened part
  for (unsigned bit = kShortFieldBits; bit < 51; ++bit) {
    const uint32_t received = uint32_t(hec_encode(uint64_t(1) << bit) ^ flips(rng, bit % 2, 32));
    const HecResult r = hec32_decode(received);
    std::fprintf(out, "S %08x %d %05llx\n", received, r.valid ? 1 : 0, (unsigned long long)r.field);
  }
  std::fclose(out);
}

}  // namespace

int main(int argc, char** argv) {
  std::mt19937_64 rng(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  std::string mode = argc > 1 ? argv[1] : "check";
  if (mode == "dump") {
    std::string dir = argc > 3 ? argv[3] : ".";
    dump_hec(dir + "/xgtc_hec_vectors.txt", rng);
    return failures ? 1 : 0;
  }
  check_hec32(rng);
  check_builder(rng);
  check_random(rng);
  check_random_errors(rng);
  check_hlend(rng);
  check_headers(rng);
  check_uncorrectable(rng);
  check_ploam(rng);
  check_truncation(rng);
  check_beats();
  check_registers(rng);
  check_stream(rng);
  for (int width : {32, 64}) check_phy(width, rng);
  std::printf("xgtc_selftest: %d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
