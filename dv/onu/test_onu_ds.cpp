#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "onu_bench.h"

namespace {

using namespace onu;

// distinct Port-IDs, none of them the idle one
std::vector<uint32_t> random_port_ids(Harness& h, unsigned count) {
  std::vector<uint32_t> ids;
  while (ids.size() < count) {
    const uint32_t id = uint32_t(h.random_below(0xFFFF));
    if (std::find(ids.begin(), ids.end(), id) == ids.end()) ids.push_back(id);
  }
  return ids;
}

void expect_at_least(Harness& h, const std::string& what, uint64_t seen, uint64_t least) {
  if (seen < least) h.fail("onu: stimulus gave " + std::to_string(seen) + " " + what + ", expected at least " +
                           std::to_string(least));
}

// Alloc-IDs of this ONU in random table entries: the broadcast Alloc-ID
// with random_delay set, and one Alloc-ID held by two entries whose
// random_delay flags differ, so the lowest index decides
std::vector<uint32_t> random_alloc_table(Harness& h, OnuConfig& config, unsigned count) {
  std::vector<uint32_t> ids{1023};
  while (ids.size() < count) {
    const uint32_t id = uint32_t(h.random_below((1u << 14) - 1));
    if (std::find(ids.begin(), ids.end(), id) == ids.end()) ids.push_back(id);
  }
  std::vector<unsigned> free;
  for (unsigned a = 0; a < config.allocs.size(); ++a) free.push_back(a);
  auto place = [&](uint32_t id, bool random_delay) {
    const size_t pick = size_t(h.random_below(free.size()));
    AllocEntry& entry = config.allocs[free[pick]];
    free.erase(free.begin() + long(pick));
    entry.valid = true;
    entry.alloc_id = id;
    entry.random_delay = random_delay;
  };
  for (size_t i = 0; i < ids.size() && !free.empty(); ++i) place(ids[i], i == 0 || h.random_below(4) == 0);
  if (!free.empty() && ids.size() > 1) place(ids[1], h.random_below(2));
  return ids;
}

// A codeword wholly inside the payload of a listed frame of an enabled port
// that delineation reaches, so that the frame is delivered errored. No
// header up to that frame's own may have three flips or a word in one of the
// `heavy` codewords. Returns 0 when the frame has no such codeword.
unsigned payload_codeword(Harness& h, const OnuBench& bench, const XgtcFrameSpec& spec, const XgtcFrame& frame,
                          const std::vector<unsigned>& heavy) {
  auto is_heavy = [&heavy](unsigned cw) { return std::find(heavy.begin(), heavy.end(), cw) != heavy.end(); };
  auto enabled = [&bench](uint32_t port_id) {
    for (const PortEntry& entry : bench.config.ports) {
      if (entry.valid && entry.port_id == port_id) return true;
    }
    return false;
  };
  if (__builtin_popcount(spec.hlend_flip) >= 3) return 0;

  std::vector<unsigned> choices;
  for (const PlacedXgem& placed : frame.xgem) {
    const uint32_t first = placed.offset + kXgemHeaderBytes;
    const bool header_lost = is_heavy(placed.offset / kRsK) || is_heavy((first - 1) / kRsK);
    if (header_lost || __builtin_popcountll(placed.flip) >= 3) break;
    if (placed.filler || !enabled(placed.header.port_id)) continue;
    const unsigned cw = (first + kRsK - 1) / kRsK;
    if ((cw + 1) * kRsK <= first + uint32_t(placed.sdu.size()) && !is_heavy(cw)) choices.push_back(cw);
  }
  return choices.empty() ? 0 : choices[size_t(h.random_below(choices.size()))];
}

}  // namespace

// Random frames with bit errors, header flips and uncorrectable codewords.
// Every XGEM frame of an enabled port arrives once and as the model
// predicts, the PLOAM messages for the ONU are read from the FIFO after each
// frame, every grant descriptor that the PHY takes is the model's, and the
// counters and interrupt status match at the end.
HBL_TEST(onu_ds_random) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 200));
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  std::mt19937_64 rng(h.random());

  const uint32_t onu_id = uint32_t(h.random_below(1023));
  const std::vector<uint32_t> port_ids = random_port_ids(h, 6);
  OnuConfig wanted = bench.random_config(onu_id, port_ids);
  const std::vector<uint32_t> alloc_ids = random_alloc_table(h, wanted, std::min(4u, bench.alloc_ids));
  wanted.fec_on = unsigned(h.random_below(16));
  bench.configure(wanted, 0);
  bench.commit_pair(random_ploam(rng, kOnuIdBroadcast), 1 + uint32_t(h.random_below(2000)), 0);
  // a second pair, committed half-way, with a bound known before the maps
  const PloamMessage second_message = random_ploam(rng, onu_id);
  const uint32_t second_delay = uint32_t(h.random_below(2001));
  bench.delay_bound = std::max(bench.delay_bound, second_delay);
  bench.reject_grants();
  bench.next_sfc = h.random() & (kFieldMask >> 1);

  RandomOptions options;
  options.xgspon = h.xgspon();
  options.onu_id = onu_id;
  options.port_ids = port_ids;
  options.alloc_ids = alloc_ids;
  options.random_padding = true;
  // a header with three flips ends the frame's delineation, so few are sent
  options.header_flip_rate = 0.005;
  bench.serdes.set_bit_error_rate(double(h.plusarg("ber_e9", 10000)) * 1e-9);

  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();
  for (unsigned i = 0; i < frame_count; ++i) {
    XgtcFrameSpec spec = random_frame(rng, options);
    bench.fit_bwmap(spec.bwmap);
    // a structure with three flips now and then, as the random rate alone
    // leaves some seeds without one
    if (i % 16 == 5 && !spec.bwmap.empty()) {
      uint64_t& flip = spec.bwmap[h.random_below(spec.bwmap.size())].flip;
      flip = 0;
      while (__builtin_popcountll(flip) < 3) flip |= uint64_t(1) << h.random_below(64);
    }
    const XgtcFrame frame = build_frame(spec);
    const unsigned heavy = h.random_below(6) == 0 ? 1 + unsigned(h.random_below(3)) : 0;
    std::vector<unsigned> codewords = bench.random_codewords(heavy);

    // Uniform draws mostly land in idle fill or on headers, and at some
    // seeds none reaches a delivered frame, so every 16th frame also gets
    // one inside a delivered payload.
    if (i % 16 == 9) {
      const unsigned inside = payload_codeword(h, bench, spec, frame, codewords);
      if (inside != 0) codewords.push_back(inside);
    }
    bench.send(frame, codewords);
  }

  bench.start();
  const auto& frames = bench.line.frames();
  const size_t switch_frame = frames.size() / 2;
  for (size_t i = 1; i < frames.size(); ++i) {
    bench.run_to_middle(frames[i]);
    bench.drain_ploams();
    if (i == switch_frame && i + 1 < frames.size()) {
      bench.commit_pair(second_message, second_delay, frames[i + 1].spec.sfc);
    }
    if (i == switch_frame + 2 && i < frames.size()) bench.check_pair("after the second commit");
  }
  bench.run_past(frames.back());
  bench.finish();

  const EventCounts& totals = bench.predictor.totals();
  if (bench.commit_results != std::vector<bool>{true, true}) h.fail("onu: the model refused a pair commit");
  if (bench.frames_predicted != frame_count) {
    h.fail("onu: the PHY model delivered " + std::to_string(bench.frames_predicted) + " frames of " +
           std::to_string(frame_count));
  }
  expect_at_least(h, "delivered XGEM frames", totals.frame_delivered, 20ull * frame_count);
  if (frame_count >= 50) {
    expect_at_least(h, "errored XGEM frames", totals.frame_errored, 1);
    expect_at_least(h, "HEC losses", totals.loss_hec, 1);
    expect_at_least(h, "corrected headers", totals.hdr_corrected, 1);
    expect_at_least(h, "kept PLOAM messages", totals.ploam_received, frame_count / 2);
    expect_at_least(h, "checked grant descriptors", bench.grants.checked(), 5ull * frame_count);
    expect_at_least(h, "corrected allocation structures", totals.alloc_corrected, 1);
    expect_at_least(h, "failed allocation structures", totals.alloc_fail, 1);
    expect_at_least(h, "chain orphans", totals.chain_orphan, 1);
    expect_at_least(h, "delayed bursts", bench.predictor.bwmap_stats().delayed, 1);
    expect_at_least(h, "bursts that took the pair", totals.sn_pair_used, 1);
    expect_at_least(h, "bursts that held a pair", bench.predictor.bwmap_stats().held, 1);
    expect_at_least(h, "chained allocations", bench.predictor.bwmap_stats().chained, 1);
  }
  bench.report("onu_ds_random");
}

// Back-to-back XGEM frames of 0 to 4 payload bytes over whole frames, every
// one of an enabled port, at the smallest spacing the format allows.
HBL_TEST(onu_ds_line_rate) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 3));
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  const std::vector<uint32_t> port_ids = random_port_ids(h, 4);
  bench.configure(bench.random_config(uint32_t(h.random_below(1023)), port_ids), 0);
  bench.next_sfc = h.random() & (kFieldMask >> 1);

  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();
  uint64_t listed = 0;
  for (unsigned i = 0; i < frame_count; ++i) {
    XgtcFrameSpec spec;
    spec.xgspon = h.xgspon();
    spec.trailer = uint32_t(h.random());
    uint32_t space = payload_end_bytes(spec.xgspon) - header_bytes(0, 0);
    while (space >= (spec.xgspon ? 16u : 20u)) {
      XgemSpec xgem;
      xgem.header.port_id = port_ids[h.random_below(port_ids.size())];
      // in clear, as the ports have no key type
      xgem.header.key_index = 0;
      xgem.header.options = uint32_t(h.random_below(1u << 18));
      xgem.header.lf = h.random_below(2);
      xgem.sdu.resize(h.random_below(5));
      for (uint8_t& byte : xgem.sdu) byte = uint8_t(h.random());
      space -= xgem_size(uint32_t(xgem.sdu.size()), spec.xgspon);
      spec.xgem.push_back(std::move(xgem));
    }
    if (space == 4) spec.remainder = 4;
    listed += spec.xgem.size();
    bench.send(build_frame(spec));
  }

  bench.start();
  bench.run_past(bench.line.frames().back());
  bench.finish();

  if (bench.stream.frames_checked() != listed) {
    h.fail("onu: " + std::to_string(bench.stream.frames_checked()) + " XGEM frames on the stream, " +
           std::to_string(listed) + " sent");
  }
  if (bench.predictor.totals().frame_delivered != listed) {
    h.fail("onu: the model delivers " + std::to_string(bench.predictor.totals().frame_delivered) + " of " +
           std::to_string(listed) + " XGEM frames");
  }
  bench.report("onu_ds_line_rate");
}

// HEC and loss cases, one frame each: an HLend with three flips, XGEM
// headers with two and with three flips, a header in an uncorrectable
// codeword, a PLI past the payload, and a loss of signal inside an XGEM
// frame of an enabled port.
HBL_TEST(onu_ds_hec) {
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  std::mt19937_64 rng(h.random());
  const std::vector<uint32_t> port_ids = random_port_ids(h, 4);
  const uint32_t onu_id = uint32_t(h.random_below(1023));
  bench.configure(bench.random_config(onu_id, port_ids), 0);
  bench.next_sfc = h.random() & (kFieldMask >> 1);
  bench.keep_predictions = true;

  RandomOptions options;
  options.xgspon = h.xgspon();
  options.onu_id = onu_id;
  options.port_ids = port_ids;
  options.header_flip_rate = 0;
  options.minimum_run_rate = 0;
  auto random_flips = [&h](unsigned count, unsigned width) {
    uint64_t mask = 0;
    while (unsigned(__builtin_popcountll(mask)) < count) mask |= uint64_t(1) << h.random_below(width);
    return mask;
  };
  // an XGEM frame of an enabled port, past the first few, by index
  auto enabled_frame = [&](const XgtcFrameSpec& spec, size_t from) {
    for (size_t k = from; k < spec.xgem.size(); ++k) {
      if (std::find(port_ids.begin(), port_ids.end(), spec.xgem[k].header.port_id) != port_ids.end()) return k;
    }
    h.fatal("onu: no XGEM frame of an enabled port in the random frame");
  };

  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();

  // HLend with three flips
  XgtcFrameSpec spec = random_frame(rng, options);
  spec.hlend_flip = uint32_t(random_flips(3, 32));
  bench.send(build_frame(spec));

  // headers with two flips all through, one with three flips half-way
  spec = random_frame(rng, options);
  for (XgemSpec& xgem : spec.xgem) xgem.flip = random_flips(2, 64);
  const uint64_t two_flip_headers = spec.xgem.size();
  bench.send(build_frame(spec));
  spec = random_frame(rng, options);
  const size_t hec_victim = enabled_frame(spec, spec.xgem.size() / 2);
  spec.xgem[hec_victim].flip = random_flips(3, 64);
  bench.send(build_frame(spec));

  // a header wholly inside a codeword made uncorrectable, with its HEC intact
  spec = random_frame(rng, options);
  XgtcFrame frame = build_frame(spec);
  unsigned heavy_cw = 0;
  for (size_t k = frame.xgem.size() / 3; k < frame.xgem.size() && heavy_cw == 0; ++k) {
    const uint32_t offset = frame.xgem[k].offset;
    if (offset / kRsK == (offset + kXgemHeaderBytes - 1) / kRsK && offset / kRsK > 0) heavy_cw = offset / kRsK;
  }
  if (heavy_cw == 0) h.fatal("onu: no XGEM header within one codeword");
  bench.send(frame, {heavy_cw});

  // a PLI that runs past the end of the payload, on the first header from
  // which the largest PLI would
  options.max_frames = 0;
  spec = random_frame(rng, options);
  uint32_t position = header_bytes(unsigned(spec.bwmap.size()), unsigned(spec.ploams.size()));
  for (;;) {
    XgemSpec xgem;
    xgem.header.port_id = port_ids[h.random_below(port_ids.size())];
    xgem.sdu.resize(h.random_below(2001));
    for (uint8_t& byte : xgem.sdu) byte = uint8_t(h.random());
    const bool last = position + xgem_size(kMaxPli, spec.xgspon) > payload_end_bytes(spec.xgspon);
    if (last) xgem.pli_override = int(kMaxPli);
    position += xgem_size(uint32_t(xgem.sdu.size()), spec.xgspon);
    spec.xgem.push_back(std::move(xgem));
    if (last) break;
  }
  // the idle fill after it needs no 4-byte gap
  if (payload_end_bytes(spec.xgspon) - spec.remainder - position == 4) spec.remainder ^= 4;
  bench.send(build_frame(spec));
  options.max_frames = RandomOptions().max_frames;

  // a loss of signal in the payload of an enabled port's frame, then frames
  // to find sync again
  // of the second half of a random frame, drawn again until it has one
  size_t cut_frame = 0;
  for (unsigned tries = 0; cut_frame == 0 && tries < 20; ++tries) {
    spec = random_frame(rng, options);
    frame = build_frame(spec);
    for (size_t k = std::max<size_t>(1, spec.xgem.size() / 2); k < spec.xgem.size(); ++k) {
      if (std::find(port_ids.begin(), port_ids.end(), frame.xgem[k].header.port_id) != port_ids.end() &&
          frame.xgem[k].sdu.size() >= 800) {
        cut_frame = k;
        break;
      }
    }
  }
  if (cut_frame == 0) h.fatal("onu: no long XGEM frame of an enabled port");
  const TxFrame& cut = bench.send(frame);
  const uint64_t cut_bit = cut.line_bit + kPsbdBits +
                           uint64_t(frame.xgem[cut_frame].offset + kXgemHeaderBytes + 300) / kRsK * kCodewordBits + 333;
  for (unsigned i = 0; i < 4; ++i) bench.send(build_frame(random_frame(rng, options)));

  bench.start();
  bench.serdes.add_loss(bench.serdes.word_of(cut_bit), 300, Serdes::Loss::kSdLow);
  bench.run_past(bench.line.frames().back());
  bench.finish();

  // the cases as the stimulus meant them, before the model's prediction is
  // trusted with them
  const EventCounts& totals = bench.predictor.totals();
  expect_at_least(h, "HLend failures", totals.hlend_fail, 1);
  expect_at_least(h, "corrected XGEM headers", totals.hdr_corrected, two_flip_headers);
  expect_at_least(h, "HEC losses", totals.loss_hec, 1);
  expect_at_least(h, "losses on an errored header", totals.loss_errored, 1);
  expect_at_least(h, "losses on a PLI", totals.loss_pli, 1);
  bool truncated = false;
  for (const FramePrediction& p : bench.predictions) {
    for (const XgemRx& xgem : p.xgem) truncated = truncated || xgem.truncated;
  }
  if (!truncated) h.fail("onu: the loss of signal cut no delivered XGEM frame");
  bench.report("onu_ds_hec");
}

// The PHY's targets through the subsystem: lock at a random bit offset on
// the second PSync, 16 symbol errors in every codeword of every frame, every
// frame accepted by the framing sublayer, and the PHY's counters as its
// model's.
HBL_TEST(onu_phy_targets) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 10));
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  std::mt19937_64 rng(h.random());
  const uint32_t onu_id = uint32_t(h.random_below(1023));
  const std::vector<uint32_t> port_ids = random_port_ids(h, 4);
  bench.configure(bench.random_config(onu_id, port_ids), 0);
  bench.next_sfc = h.random() & (kFieldMask >> 1);

  RandomOptions options;
  options.xgspon = h.xgspon();
  options.onu_id = onu_id;
  options.port_ids = port_ids;
  options.header_flip_rate = 0;
  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();
  for (unsigned i = 0; i < frame_count; ++i) bench.send(build_frame(random_frame(rng, options)), {}, kRsT);

  bench.start();
  const auto& frames = bench.line.frames();
  for (size_t i = 1; i < frames.size(); ++i) {
    bench.run_to_middle(frames[i]);
    bench.drain_ploams();
  }
  bench.run_past(frames.back());
  bench.finish();

  const auto& syncs = bench.phy.syncs();
  if (syncs.size() != 1 || syncs[0].line_bit != int64_t(frames[1].line_bit)) {
    h.fail("onu: the PHY model declared sync " + std::to_string(syncs.size()) + " times, not once at frame 1");
  }
  if (bench.predictor.totals().frame_ok != frame_count) {
    h.fail("onu: " + std::to_string(bench.predictor.totals().frame_ok) + " frames accepted of " +
           std::to_string(frame_count));
  }
  if (bench.phy.counters().corrected_symbols != uint32_t(frame_count * kCodewords * kRsT)) {
    h.fail("onu: the PHY model corrected " + std::to_string(bench.phy.counters().corrected_symbols) + " symbols");
  }
  bench.write(HBL_SNAPSHOT_OFFSET, HBL_SNAPSHOT_TAKE_MASK);
  const auto expected = bench.phy.counters().as_array();
  for (unsigned i = 0; i < expected.size(); ++i) {
    const uint32_t value = bench.read(HBL_CORRECTED_SYMBOLS_OFFSET + 4 * i);
    if (value != expected[i]) {
      h.fail("onu: PHY counter " + std::to_string(i) + " reads " + std::to_string(value) + ", model " +
             std::to_string(expected[i]));
    }
  }
  bench.report("onu_phy_targets");
}

namespace {

// an XGEM frame of `port_id` in clear with `length` random bytes and
// random padding
XgemSpec random_xgem(Harness& h, uint32_t port_id, uint32_t length) {
  XgemSpec xgem;
  xgem.header.port_id = port_id;
  xgem.header.key_index = 0;
  xgem.header.options = uint32_t(h.random_below(1u << 18));
  xgem.header.lf = h.random_below(2);
  xgem.sdu.resize(length);
  for (uint8_t& byte : xgem.sdu) byte = uint8_t(h.random());
  for (uint8_t& byte : xgem.pad) byte = uint8_t(h.random());
  return xgem;
}

// frames of `port_id` from the payload start up to byte `end`, the last one
// of `last_pli` bytes
XgtcFrameSpec frames_to(Harness& h, uint32_t end, uint32_t last_pli, uint32_t port_id) {
  XgtcFrameSpec spec;
  spec.xgspon = h.xgspon();
  uint32_t position = header_bytes(0, 0);
  const uint32_t last_size = xgem_size(last_pli, spec.xgspon);
  while (end - position - last_size > 16008 + 16) {
    spec.xgem.push_back(random_xgem(h, port_id, 16000));
    position += 16008;
  }
  spec.xgem.push_back(random_xgem(h, port_id, end - position - last_size - kXgemHeaderBytes));
  spec.xgem.push_back(random_xgem(h, port_id, last_pli));
  return spec;
}

}  // namespace

// XGEM frames of every PLI modulo 8 back to back, with random padding bytes
// and a random trailer, so that the next header is found only by the
// padding rule of the mode.
HBL_TEST(onu_ds_align) {
  const unsigned frame_count = unsigned(h.plusarg("frames", 4));
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  const std::vector<uint32_t> port_ids = random_port_ids(h, 4);
  const uint32_t onu_id = uint32_t(h.random_below(1023));
  bench.configure(bench.random_config(onu_id, port_ids), 0);
  bench.next_sfc = h.random() & (kFieldMask >> 1);
  std::mt19937_64 rng(h.random());

  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();
  uint64_t listed = 0;
  std::array<uint64_t, 8> residues{};
  for (unsigned i = 0; i < frame_count; ++i) {
    XgtcFrameSpec spec;
    spec.xgspon = h.xgspon();
    spec.trailer = uint32_t(h.random());
    const unsigned ploams = unsigned(h.random_below(3));
    for (unsigned m = 0; m < ploams; ++m) spec.ploams.push_back(random_ploam(rng, (onu_id + 1) % 1023));
    uint32_t space = payload_end_bytes(spec.xgspon) - header_bytes(0, ploams);
    for (unsigned n = 0;; ++n) {
      const uint32_t residue = n % 8;
      const uint32_t length = h.random_below(40) == 0 ? kMaxPli - 7 + residue : 8 * uint32_t(h.random_below(200)) + residue;
      const uint32_t size = xgem_size(length, spec.xgspon);
      if (size > space || space - size == 4) break;
      space -= size;
      const unsigned kind = unsigned(h.random_below(8));
      const uint32_t port_id = kind == 0 ? kPortIdle : kind == 1 ? 0xFFFE : port_ids[h.random_below(port_ids.size())];
      if (kind > 1 || std::find(port_ids.begin(), port_ids.end(), port_id) != port_ids.end()) {
        ++listed;
        ++residues[residue];
      }
      spec.xgem.push_back(random_xgem(h, port_id, length));
    }
    bench.send(build_frame(spec));
  }

  bench.start();
  bench.run_past(bench.line.frames().back());
  bench.finish();

  const EventCounts& totals = bench.predictor.totals();
  if (bench.stream.frames_checked() != listed || totals.frame_delivered != listed) {
    h.fail("onu: " + std::to_string(bench.stream.frames_checked()) + " XGEM frames on the stream and " +
           std::to_string(totals.frame_delivered) + " in the model, " + std::to_string(listed) + " sent");
  }
  if (totals.loss_hec + totals.loss_errored + totals.loss_pli != 0) h.fail("onu: the model lost delineation");
  for (unsigned r = 0; r < 8; ++r) expect_at_least(h, "frames of PLI " + std::to_string(r) + " modulo 8", residues[r], 2);
  bench.report("onu_ds_align");
}

// The end of the payload: a last header in the 8 bytes before the payload
// end, a frame padded up to it, a PLI that reaches word 33,858 (past the
// payload in XGS-PON, the frame's last word in XG-PON) and a PLI far past
// it. The XGS-PON trailer holds values the receiver must ignore.
HBL_TEST(onu_ds_tail) {
  OnuBench bench(h, unsigned(h.random_below(unsigned(h.width()))));
  const std::vector<uint32_t> port_ids = random_port_ids(h, 4);
  bench.configure(bench.random_config(uint32_t(h.random_below(1023)), port_ids), 0);
  bench.next_sfc = h.random() & (kFieldMask >> 1);
  bench.keep_predictions = true;
  const bool xgspon = h.xgspon();
  const uint32_t end = payload_end_bytes(xgspon);
  const uint32_t port = port_ids[0];
  XgemHeader decoy;
  decoy.port_id = port;

  bench.line.add_noise(uint64_t(h.width()) * 400 + h.random_below(64));
  bench.send_quiet();

  // the last header in the last 8 bytes, with a trailer that starts a header
  XgtcFrameSpec spec = frames_to(h, end, 0, port);
  spec.trailer = uint32_t(hec_encode(xgem_field(decoy)) >> 32);
  bench.send(build_frame(spec));

  // a frame padded up to the payload end, trailer of padding bytes
  const uint32_t padded_pli = 1 + uint32_t(h.random_below(xgem_align_bytes(xgspon) - 1));
  spec = frames_to(h, end, padded_pli, port);
  spec.trailer = 0x55555555;
  bench.send(build_frame(spec));

  // a PLI that ends the frame at word 33,858, from a header 1 to 9 words
  // before the payload end
  const uint32_t header = end - 8 - 8 * uint32_t(h.random_below(5));
  spec = frames_to(h, header, 0, port);
  spec.xgem.pop_back();
  spec.xgem.back().sdu.resize(spec.xgem.back().sdu.size() + 8);
  spec.trailer = uint32_t(h.random());
  const uint32_t reach = kXgtcBytes - header - kXgemHeaderBytes;
  spec.xgem.push_back(random_xgem(h, port, xgspon ? 0 : reach));
  if (xgspon) {
    spec.xgem.back().pli_override = int(reach);
    spec.fill = Fill::kZeros;
  }
  bench.send(build_frame(spec));

  // the largest PLI from the last header
  spec = frames_to(h, end, 0, port);
  spec.xgem.back().pli_override = int(kMaxPli);
  spec.trailer = uint32_t(h.random());
  bench.send(build_frame(spec));
  bench.send_quiet();

  bench.start();
  bench.run_past(bench.line.frames().back());
  bench.finish();

  // the cases as the stimulus meant them
  const auto& p = bench.predictions;
  const Loss reach_loss = xgspon ? Loss::kPli : Loss::kNone;
  if (p.size() != 5 || p[0].loss != Loss::kNone || p[0].xgem.back().hdr_word != end / 4 - 2 ||
      p[1].loss != Loss::kNone || p[1].xgem.back().payload.size() != padded_pli || p[2].loss != reach_loss ||
      p[3].loss != Loss::kPli || p[3].loss_word != end / 4 - 2) {
    h.fail("onu: the model's outcomes of the payload end cases are not those the stimulus meant");
  }
  bench.report("onu_ds_tail");
}
