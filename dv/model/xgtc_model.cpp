#include "xgtc_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>
#include <stdexcept>

namespace hbl_model {
namespace xgtc {

namespace {

uint32_t load_be32(const uint8_t* bytes) {
  return (uint32_t(bytes[0]) << 24) | (uint32_t(bytes[1]) << 16) | (uint32_t(bytes[2]) << 8) | bytes[3];
}

uint64_t load_be64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 8; ++i) value = (value << 8) | bytes[i];
  return value;
}

void store_be32(uint8_t* bytes, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes[i] = uint8_t(value >> (24 - 8 * i));
}

void store_be64(uint8_t* bytes, uint64_t value) {
  for (int i = 0; i < 8; ++i) bytes[i] = uint8_t(value >> (56 - 8 * i));
}

// the bytes of a unit before the cut, zeros after it
uint64_t cut_unit(const uint8_t* bytes, uint32_t start, uint32_t cut) {
  uint64_t value = 0;
  for (uint32_t i = 0; i < 8; ++i) value = (value << 8) | (start + i < cut ? bytes[start + i] : 0);
  return value;
}

uint64_t bits_of(uint64_t value, unsigned count) { return value & ((uint64_t(1) << count) - 1); }

// a mask of `count` distinct bits below bit `width`
uint64_t random_flips(std::mt19937_64& rng, unsigned count, unsigned width) {
  uint64_t mask = 0;
  while (unsigned(__builtin_popcountll(mask)) < count) mask |= uint64_t(1) << (rng() % width);
  return mask;
}

unsigned random_flip_count(std::mt19937_64& rng, double rate, bool three) {
  if (std::uniform_real_distribution<double>(0, 1)(rng) >= rate) return 0;
  unsigned pick = unsigned(rng() % 5);
  if (pick == 4 && three) return 3;
  return pick < 2 ? 1 : 2;
}

}  // namespace

// HEC

uint32_t hec32_encode(uint32_t field) {
  return uint32_t(hec_encode(bits_of(field, kShortFieldBits)));
}

HecResult hec32_decode(uint32_t structure) {
  HecResult result = hec_decode(structure);
  if (result.valid && (result.field >> kShortFieldBits) != 0) return HecResult{};
  return result;
}

// fields

uint32_t hlend_field(unsigned bwmap_len, unsigned ploam_count) {
  return uint32_t(bits_of(bwmap_len, 11) << 8 | bits_of(ploam_count, 8));
}

uint64_t allocation_field(const Allocation& a) {
  return bits_of(a.alloc_id, 14) << 37 | uint64_t(a.dbru) << 36 | uint64_t(a.ploamu) << 35 |
         bits_of(a.start_time, 16) << 19 | bits_of(a.grant_size, 16) << 3 | uint64_t(a.fwi) << 2 |
         bits_of(a.profile, 2);
}

Allocation allocation_of(uint64_t field) {
  Allocation a;
  a.alloc_id = uint32_t(bits_of(field >> 37, 14));
  a.dbru = (field >> 36) & 1;
  a.ploamu = (field >> 35) & 1;
  a.start_time = uint32_t(bits_of(field >> 19, 16));
  a.grant_size = uint32_t(bits_of(field >> 3, 16));
  a.fwi = (field >> 2) & 1;
  a.profile = unsigned(bits_of(field, 2));
  return a;
}

uint64_t xgem_field(const XgemHeader& h) {
  return bits_of(h.pli, 14) << 37 | bits_of(h.key_index, 2) << 35 | bits_of(h.port_id, 16) << 19 |
         bits_of(h.options, 18) << 1 | uint64_t(h.lf);
}

XgemHeader xgem_header_of(uint64_t field) {
  XgemHeader h;
  h.pli = uint32_t(bits_of(field >> 37, 14));
  h.key_index = unsigned(bits_of(field >> 35, 2));
  h.port_id = uint32_t(bits_of(field >> 19, 16));
  h.options = uint32_t(bits_of(field >> 1, 18));
  h.lf = field & 1;
  return h;
}

uint32_t us_header_field(uint32_t onu_id, uint32_t ind) { return uint32_t(bits_of(onu_id, 10) << 9 | bits_of(ind, 9)); }

PloamMessage random_ploam(std::mt19937_64& rng, uint32_t onu_id) {
  PloamMessage message;
  for (uint8_t& byte : message) byte = uint8_t(rng());
  message[0] = uint8_t((message[0] & 0xFC) | ((onu_id >> 8) & 3));
  message[1] = uint8_t(onu_id);
  return message;
}

uint32_t ploam_onu_id(const uint8_t* message) { return ((uint32_t(message[0]) << 8) | message[1]) & 0x3FF; }

// OLT keys

void OltKeys::set(unsigned slot, const aes::Key& key) {
  if (slot >= kKeySlots) throw std::invalid_argument("xgtc: key slot");
  slots[slot].valid = true;
  slots[slot].key = key;
}

unsigned OltKeys::key_type(uint32_t port_id) const {
  const auto found = port_key_type.find(port_id);
  return found == port_key_type.end() ? kKeyNone : found->second & 3;
}

const aes::Key* OltKeys::key_for(uint32_t port_id, unsigned key_index) const {
  if (key_index != 1 && key_index != 2) return nullptr;
  const unsigned type = key_type(port_id);
  if (type != kKeyUnicast && type != kKeyBroadcast) return nullptr;
  const KeySlot& slot = slots[key_slot(type, key_index)];
  return slot.valid ? &slot.key : nullptr;
}

// frame builder

uint32_t header_bytes(unsigned bwmap_len, unsigned ploam_count) {
  return kHlendBytes + kAllocBytes * bwmap_len + kPloamBytes * ploam_count;
}

XgtcFrame build_frame(const XgtcFrameSpec& spec) {
  if (spec.bwmap.size() > kMaxBwmapLen || spec.ploams.size() > kMaxPloamCount) {
    throw std::invalid_argument("xgtc: header too long for HLend");
  }
  if (spec.remainder != 0 && (spec.remainder != 4 || spec.xgspon)) throw std::invalid_argument("xgtc: remainder");
  const uint32_t align = xgem_align_bytes(spec.xgspon);
  const uint32_t end = payload_end_bytes(spec.xgspon);
  XgtcFrame frame;
  frame.bytes.assign(kXgtcBytes, 0);
  uint8_t* out = frame.bytes.data();

  // header
  const unsigned bwmap_len = unsigned(spec.bwmap.size());
  const unsigned ploam_count = unsigned(spec.ploams.size());
  store_be32(out, hec32_encode(hlend_field(bwmap_len, ploam_count)) ^ spec.hlend_flip);
  uint32_t position = kHlendBytes;
  for (const Allocation& allocation : spec.bwmap) {
    store_be64(out + position, hec_encode(allocation_field(allocation)) ^ allocation.flip);
    position += kAllocBytes;
  }
  for (const PloamMessage& message : spec.ploams) {
    std::copy(message.begin(), message.end(), out + position);
    position += kPloamBytes;
  }
  frame.payload_start = position;

  // listed XGEM frames
  for (const XgemSpec& xgem : spec.xgem) {
    const uint32_t length = uint32_t(xgem.sdu.size());
    if (length > kMaxPli) throw std::invalid_argument("xgtc: SDU above the largest PLI");
    const uint32_t size = xgem_size(length, spec.xgspon);
    if (position + size > end) throw std::invalid_argument("xgtc: XGEM frames overrun the payload");
    PlacedXgem placed;
    placed.offset = position;
    placed.header = xgem.header;
    placed.header.pli = length;
    placed.flip = xgem.flip;
    placed.pli_override = xgem.pli_override;
    placed.sdu = xgem.sdu;
    XgemHeader sent = placed.header;
    if (xgem.pli_override >= 0) sent.pli = uint32_t(xgem.pli_override);
    store_be64(out + position, hec_encode(xgem_field(sent)) ^ xgem.flip);
    std::copy(xgem.sdu.begin(), xgem.sdu.end(), out + position + kXgemHeaderBytes);
    for (uint32_t i = length; i < padded(length, align); ++i) out[position + kXgemHeaderBytes + i] = xgem.pad[i - length];
    position += size;
    frame.xgem.push_back(std::move(placed));
  }

  // idle frames up to the remainder
  if (spec.fill == Fill::kIdle) {
    if (position + spec.remainder > end) throw std::invalid_argument("xgtc: no room for the remainder");
    uint32_t space = end - spec.remainder - position;
    if (space == 4 || space % align != 0) throw std::invalid_argument("xgtc: idle fill does not end on the alignment");
    while (space > 0) {
      uint32_t size = std::min<uint32_t>(space, xgem_size(kMaxPli, spec.xgspon));
      if (space - size == 4) size -= 4;
      PlacedXgem placed;
      placed.offset = position;
      placed.header.pli = std::min(size - kXgemHeaderBytes, kMaxPli);
      placed.header.port_id = kPortIdle;
      placed.sdu.assign(placed.header.pli, 0);
      placed.filler = true;
      store_be64(out + position, hec_encode(xgem_field(placed.header)));
      for (uint32_t i = kXgemHeaderBytes + placed.header.pli; i < size; ++i) out[position + i] = kPaddingByte;
      position += size;
      space -= size;
      frame.xgem.push_back(std::move(placed));
    }
  }
  if (spec.xgspon) store_be32(out + end, spec.trailer);
  for (PlacedXgem& placed : frame.xgem) placed.sent = placed.sdu;
  if (spec.keys) encrypt_frame(frame, *spec.keys, spec.sfc);
  return frame;
}

unsigned encrypt_frame(XgtcFrame& frame, const OltKeys& keys, uint64_t sfc) {
  unsigned count = 0;
  for (PlacedXgem& placed : frame.xgem) {
    placed.sent = placed.sdu;
    placed.encrypted = false;
    if (placed.filler) continue;
    const aes::Key* key = keys.key_for(placed.header.port_id, placed.header.key_index);
    if (!key) continue;
    const uint32_t hdr_word = placed.offset / 4;
    placed.sent = aes::xgem_crypt(*key, sfc, hdr_word, placed.sdu);
    placed.encrypted = true;
    placed.slot = key_slot(keys.key_type(placed.header.port_id), placed.header.key_index);
    placed.key = *key;
    std::copy(placed.sent.begin(), placed.sent.end(), frame.bytes.begin() + placed.offset + kXgemHeaderBytes);
    ++count;
  }
  return count;
}

// random content

XgtcFrameSpec random_frame(std::mt19937_64& rng, const RandomOptions& options) {
  XgtcFrameSpec spec;
  spec.xgspon = options.xgspon;
  auto below = [&rng](uint64_t bound) { return bound ? rng() % bound : 0; };
  auto chance = [&rng](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };

  const unsigned allocs = unsigned(below(options.max_allocs + 1));
  for (unsigned i = 0; i < allocs; ++i) {
    Allocation a;
    unsigned kind = unsigned(below(10));
    if (kind < 5 && !options.alloc_ids.empty()) {
      a.alloc_id = options.alloc_ids[below(options.alloc_ids.size())];
    } else if (kind < 6) {
      a.alloc_id = 1023;  // broadcast
    } else {
      a.alloc_id = uint32_t(below(1u << 14));
    }
    a.dbru = rng() & 1;
    a.ploamu = below(8) == 0;
    a.start_time = chance(0.25) && i > 0 ? kStartTimeChain : uint32_t(below(options.xgspon ? 9720 : 38880));
    a.grant_size = uint32_t(below(4000));
    a.fwi = below(16) == 0;
    a.profile = unsigned(below(4));
    a.flip = random_flips(rng, random_flip_count(rng, options.header_flip_rate, options.three_flips), 64);
    spec.bwmap.push_back(a);
  }

  const unsigned ploams = unsigned(below(options.max_ploams + 1));
  for (unsigned i = 0; i < ploams; ++i) {
    unsigned kind = unsigned(below(5));
    uint32_t onu_id = kind < 2 ? options.onu_id : kind == 2 ? kOnuIdBroadcast : uint32_t(below(1023));
    spec.ploams.push_back(random_ploam(rng, onu_id));
  }
  spec.hlend_flip = uint32_t(random_flips(rng, random_flip_count(rng, options.header_flip_rate / 4, options.three_flips), 32));

  if (options.xgspon) {
    // a trailer that would pass for the start of a header of an enabled port
    // now and then, random otherwise
    XgemHeader decoy;
    if (!options.port_ids.empty()) decoy.port_id = options.port_ids[below(options.port_ids.size())];
    spec.trailer = chance(0.3) ? uint32_t(hec_encode(xgem_field(decoy)) >> 32) : uint32_t(rng());
  } else {
    spec.remainder = chance(0.5) ? 4 : 0;
  }
  uint32_t space = payload_end_bytes(options.xgspon) - header_bytes(allocs, ploams) - spec.remainder;
  const unsigned frames = unsigned(below(options.max_frames + 1));
  unsigned minimum_run = 0;
  for (unsigned i = 0; i < frames; ++i) {
    if (minimum_run == 0 && chance(options.minimum_run_rate)) minimum_run = 5 + unsigned(below(40));
    XgemSpec xgem;
    uint32_t length;
    if (minimum_run) {
      --minimum_run;
      length = uint32_t(below(5));
    } else {
      length = uint32_t(below(options.max_sdu + 1));
    }
    const uint32_t size = xgem_size(length, options.xgspon);
    if (size > space || space - size == 4) break;
    space -= size;
    unsigned kind = unsigned(below(20));
    if (kind < 12 && !options.port_ids.empty()) {
      xgem.header.port_id = options.port_ids[below(options.port_ids.size())];
    } else if (kind < 14) {
      xgem.header.port_id = kPortIdle;
    } else {
      xgem.header.port_id = uint32_t(below(0xFFFF));
    }
    xgem.header.key_index = unsigned(below(4));
    xgem.header.options = uint32_t(below(1u << 18));
    xgem.header.lf = below(4) != 0;
    xgem.sdu.resize(length);
    for (uint8_t& byte : xgem.sdu) byte = uint8_t(rng());
    if (options.random_padding) {
      for (uint8_t& byte : xgem.pad) byte = uint8_t(rng());
    }
    xgem.flip = random_flips(rng, random_flip_count(rng, options.header_flip_rate, options.three_flips), 64);
    spec.xgem.push_back(std::move(xgem));
  }
  return spec;
}

// the PHY frame

const TxFrame& add_xgtc_frame(LineStream& line, const FrameSpec& spec, const std::vector<uint8_t>& xgtc) {
  if (xgtc.size() != kXgtcBytes) throw std::invalid_argument("xgtc: frame size");
  // skip the random data a PHY frame would take, so that later draws from
  // the line stay where they were
  line.rng().discard(kPayloadBytes / 8);
  return line.add_frame(spec, xgtc);
}

// what the PHY delivers

bool DeliveredFrame::errored(uint32_t first, uint32_t count) const {
  if (count == 0) return false;
  const uint32_t last = first + count - 1;
  for (uint32_t cw = first / kRsK; cw <= last / kRsK && cw < uncorrectable.size(); ++cw) {
    if (uncorrectable[cw]) return true;
  }
  return false;
}

DeliveredFrame clean_delivery(const std::vector<uint8_t>& xgtc, uint64_t sfc) {
  DeliveredFrame frame;
  frame.sfc = sfc;
  frame.bytes = xgtc;
  frame.uncorrectable.assign(kCodewords, 0);
  return frame;
}

std::vector<DeliveredFrame> take_frames(std::deque<PredictedCodeword>& codewords) {
  std::vector<DeliveredFrame> frames;
  for (;;) {
    size_t count = 0;
    for (size_t i = 0; i < codewords.size() && codewords[i].final; ++i) {
      if (codewords[i].last) {
        count = i + 1;
        break;
      }
    }
    if (count == 0) break;
    DeliveredFrame frame;
    frame.sfc = codewords.front().sfc;
    for (size_t i = 0; i < count; ++i) {
      const PredictedCodeword& codeword = codewords[i];
      if (codeword.cw_index != i) throw std::logic_error("xgtc: delivered codewords out of order");
      frame.bytes.insert(frame.bytes.end(), codeword.delivered.begin(), codeword.delivered.end());
      frame.uncorrectable.push_back(codeword.rs.uncorrectable);
    }
    frame.truncated = codewords[count - 1].truncated;
    codewords.erase(codewords.begin(), codewords.begin() + long(count));
    frames.push_back(std::move(frame));
  }
  return frames;
}

bool BeatCollector::beat(uint64_t data, bool last, const PredictedBeat& user) {
  if (user.sof) {
    frame_ = DeliveredFrame{};
    frame_.sfc = user.sfc;
    open_ = true;
  }
  if (!open_) throw std::logic_error("xgtc: beat outside a frame");
  for (int i = 0; i < width_ / 8; ++i) frame_.bytes.push_back(uint8_t(data >> (width_ - 8 - 8 * i)));
  if (user.cw_index == frame_.uncorrectable.size()) frame_.uncorrectable.push_back(user.uncorrectable);
  if (!last) return false;
  frame_.truncated = user.truncated;
  open_ = false;
  return true;
}

// prediction

std::array<uint32_t, 14> PloamRx::window_words() const {
  std::array<uint32_t, 14> words{};
  for (unsigned i = 0; i < 12; ++i) words[i] = load_be32(&bytes[4 * i]);
  words[12] = uint32_t(errored) << 31 | uint32_t((sfc >> 32) & 0x7FFFF);
  words[13] = uint32_t(sfc);
  return words;
}

std::vector<XgemBeat> XgemRx::beats(int width, bool zero_pli_beat) const {
  const unsigned lanes = unsigned(width / 8);
  const uint32_t full = (1u << lanes) - 1;
  std::vector<XgemBeat> out;
  if (payload.empty()) {
    if (truncated || zero_pli_beat) out.push_back({0, 0, true, truncated});
    return out;
  }
  for (size_t first = 0; first < payload.size(); first += lanes) {
    const unsigned count = unsigned(std::min<size_t>(lanes, payload.size() - first));
    const bool last = first + lanes >= payload.size();
    XgemBeat beat{0, 0, last, errored_by(uint32_t(first + count)) || (truncated && last)};
    for (unsigned i = 0; i < lanes; ++i) beat.data = (beat.data << 8) | (i < count ? payload[first + i] : 0);
    beat.keep = full & ~((1u << (lanes - count)) - 1);
    out.push_back(beat);
  }
  return out;
}

EventCounts& EventCounts::operator+=(const EventCounts& o) {
  frame_ok += o.frame_ok;
  hlend_corrected += o.hlend_corrected;
  hlend_fail += o.hlend_fail;
  ploam_received += o.ploam_received;
  ploam_errored += o.ploam_errored;
  ploam_dropped_full += o.ploam_dropped_full;
  frame_delivered += o.frame_delivered;
  frame_errored += o.frame_errored;
  frame_idle += o.frame_idle;
  frame_other_port += o.frame_other_port;
  hdr_corrected += o.hdr_corrected;
  loss_hec += o.loss_hec;
  loss_errored += o.loss_errored;
  loss_pli += o.loss_pli;
  alloc_corrected += o.alloc_corrected;
  alloc_fail += o.alloc_fail;
  alloc_matched += o.alloc_matched;
  chain_orphan += o.chain_orphan;
  fwi += o.fwi;
  burst_dropped += o.burst_dropped;
  allocs_dropped += o.allocs_dropped;
  sn_pair_used += o.sn_pair_used;
  for (unsigned slot = 0; slot < kKeySlots; ++slot) frame_decrypted[slot] += o.frame_decrypted[slot];
  drop_key_reserved += o.drop_key_reserved;
  drop_key_invalid += o.drop_key_invalid;
  drop_key_type += o.drop_key_type;
  return *this;
}

bool EventCounts::operator==(const EventCounts& o) const { return describe() == o.describe(); }

std::string EventCounts::describe() const {
  std::ostringstream out;
  out << "frame_ok " << frame_ok << " hlend_corrected " << hlend_corrected << " hlend_fail " << hlend_fail
      << " ploam_received " << ploam_received << " ploam_errored " << ploam_errored << " ploam_dropped_full "
      << ploam_dropped_full << " frame_delivered " << frame_delivered << " frame_errored " << frame_errored
      << " frame_idle " << frame_idle << " frame_other_port " << frame_other_port << " hdr_corrected "
      << hdr_corrected << " loss_hec " << loss_hec << " loss_errored " << loss_errored << " loss_pli " << loss_pli
      << " alloc_corrected " << alloc_corrected << " alloc_fail " << alloc_fail << " alloc_matched " << alloc_matched
      << " chain_orphan " << chain_orphan << " fwi " << fwi << " burst_dropped " << burst_dropped
      << " allocs_dropped " << allocs_dropped << " sn_pair_used " << sn_pair_used;
  // the stage's counts only once there are any, so that logs without it read as before
  uint64_t decrypted = 0;
  for (uint64_t count : frame_decrypted) decrypted += count;
  if (decrypted + key_drops() > 0) {
    out << " frame_decrypted";
    for (uint64_t count : frame_decrypted) out << " " << count;
    out << " drop_key_reserved " << drop_key_reserved << " drop_key_invalid " << drop_key_invalid
        << " drop_key_type " << drop_key_type;
  }
  return out.str();
}

bool port_lookup(const OnuConfig& config, uint32_t port_id, bool& omci) {
  unsigned key_type = kKeyNone;
  return port_lookup(config, port_id, omci, key_type);
}

bool port_lookup(const OnuConfig& config, uint32_t port_id, bool& omci, unsigned& key_type) {
  bool found = false;
  omci = false;
  key_type = kKeyNone;
  if (port_id == kPortIdle) return false;
  for (const PortEntry& entry : config.ports) {
    if (!entry.valid || entry.port_id != port_id) continue;
    if (!found || config.omci_any_match) omci = omci || entry.omci;
    key_type |= entry.key_type & 3;
    found = true;
  }
  return found;
}

int alloc_lookup(const OnuConfig& config, uint32_t alloc_id) {
  for (size_t a = 0; a < config.allocs.size(); ++a) {
    if (config.allocs[a].valid && config.allocs[a].alloc_id == alloc_id) return int(a);
  }
  return -1;
}

// grant descriptors

BwmapGrant BwmapGrant::unpack(const std::array<uint32_t, 4>& words) {
  auto field = [&words](unsigned low, unsigned width) {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; ++i) {
      const unsigned bit = low + i;
      value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  };
  BwmapGrant grant;
  grant.seed = field(0, 58);
  grant.fec_on = field(58, 1);
  grant.profile = unsigned(field(59, 3));
  grant.length = uint32_t(field(62, 16));
  grant.start = uint32_t(field(78, 16));
  grant.sfc_low = unsigned(field(94, 8));
  grant.tag = unsigned(field(102, 8));
  grant.start_ref = field(110, 1);
  return grant;
}

bool BwmapGrant::operator==(const BwmapGrant& o) const {
  return start_ref == o.start_ref && tag == o.tag && sfc_low == o.sfc_low && start == o.start &&
         length == o.length && profile == o.profile && fec_on == o.fec_on && seed == o.seed;
}

std::string BwmapGrant::describe() const {
  std::ostringstream out;
  out << "tag " << tag << " sfc_low " << sfc_low << " start " << start << " length " << length << " profile "
      << profile << " fec_on " << fec_on << " seed 0x" << std::hex << seed << std::dec << " start_ref " << start_ref;
  return out.str();
}

// serial-number pair

bool OnuPredictor::commit_pair(const PloamMessage& message, uint32_t delay) {
  // without held grants every list of the maps before is gone by now
  if (!config_.grants_held) references_ = {};
  ++commits_;
  if (references_[bank_ ^ 1]) {
    ++refused_;
    return false;
  }
  load_pair(message, delay);
  return true;
}

void OnuPredictor::load_pair(const PloamMessage& message, uint32_t delay) {
  bank_ ^= 1;
  banks_[bank_] = {message, delay & kSnDelayMask};
}

bool OnuPredictor::pair_busy() const { return config_.grants_held && references_[bank_ ^ 1] != 0; }

uint32_t OnuPredictor::sn_pair_register() const {
  return pair_delay() | uint32_t(bank_) << 16 | uint32_t(pair_busy()) << 31;
}

void OnuPredictor::release_pair(unsigned bank) {
  if (references_[bank & 1] == 0) throw std::logic_error("xgtc: pair released without a reference");
  --references_[bank & 1];
}

void OnuPredictor::release_grants() {
  fifo_count_ = queue_count_ = 0;
  references_ = {};
}

void OnuPredictor::line_reset() {
  const std::vector<PortEntry> ports(config_.ports.size());
  const std::vector<AllocEntry> allocs(config_.allocs.size());
  config_.onu_id = 0;
  config_.onu_id_valid = false;
  config_.ports = ports;
  config_.allocs = allocs;
  config_.fec_on = 0;
  config_.grants_held = false;
  fifo_.clear();
  totals_ = EventCounts();
  open_ = false;
  banks_ = {};
  bank_ = 0;
  references_ = {};
  fifo_count_ = queue_count_ = 0;
  map_active_ = false;
  map_next_ = 0;
}

void OnuPredictor::ploam_pop() {
  if (!fifo_.empty()) fifo_.pop_front();
}

FramePrediction OnuPredictor::frame(const DeliveredFrame& delivered) {
  FramePrediction out;
  if (delivered.bytes.size() > kXgtcBytes || delivered.bytes.size() % kRsK != 0 ||
      delivered.uncorrectable.size() != delivered.bytes.size() / kRsK ||
      (!delivered.truncated && delivered.bytes.size() != kXgtcBytes) || delivered.bytes.empty()) {
    throw std::invalid_argument("xgtc: delivered frame is not whole codewords");
  }
  map_start(delivered, out);
  frame_rest(delivered, out);
  return out;
}

bool OnuPredictor::map_start(const DeliveredFrame& partial, FramePrediction& out) {
  if (partial.bytes.empty() || partial.uncorrectable.empty()) throw std::invalid_argument("xgtc: no codeword to start a map");
  out = FramePrediction();
  map_active_ = false;
  if (!hlend(partial, out)) return false;
  // the frame record closes a burst left open by a map cut between structures
  close_burst(out);
  if (!config_.grants_held) release_grants();
  map_active_ = true;
  map_next_ = 0;
  return true;
}

void OnuPredictor::frame_rest(const DeliveredFrame& delivered, FramePrediction& out) {
  out.received_bytes = uint32_t(delivered.bytes.size());
  if (out.accepted) {
    map_take(delivered, out, true);
    header(delivered, out);
    payload(delivered, out);
  }
  totals_ += out.events;
}

// an HLend from an uncorrectable codeword can decode to wrong lengths
bool OnuPredictor::hlend(const DeliveredFrame& delivered, FramePrediction& out) {
  out.sfc = delivered.sfc;
  out.received_bytes = uint32_t(delivered.bytes.size());
  const HecResult decoded = hec32_decode(load_be32(delivered.bytes.data()));
  if (!decoded.valid || delivered.uncorrectable[0]) {
    out.events.hlend_fail = 1;
    return false;
  }
  out.accepted = true;
  out.events.frame_ok = 1;
  out.events.hlend_corrected = decoded.flipped ? 1 : 0;
  out.bwmap_len = unsigned(decoded.field >> 8) & kMaxBwmapLen;
  out.ploam_count = unsigned(decoded.field) & kMaxPloamCount;
  out.payload_start = header_bytes(out.bwmap_len, out.ploam_count);
  return true;
}

// Allocation units up to the cut, as far as `delivered` holds them. A
// truncated frame is cut at a codeword boundary, a multiple of 8 bytes, and
// units start 4 bytes off it, so the cut always falls inside a unit. That
// unit closes the frame with its first word and a second word of 0.
void OnuPredictor::map_take(const DeliveredFrame& delivered, FramePrediction& out, bool whole) {
  if (!map_active_) return;
  const uint32_t cut = uint32_t(delivered.bytes.size());
  const uint8_t* bytes = delivered.bytes.data();
  for (; map_next_ < out.bwmap_len; ++map_next_) {
    const uint32_t start = kHlendBytes + kAllocBytes * map_next_;
    if (start + kAllocBytes > cut) {
      if (!whole) return;
      // a map cut by truncation ends with an errored unit, which closes it
      if (start < cut) structure({UnitKind::kAlloc, true, true, true, cut_unit(bytes, start, cut)}, out);
      map_active_ = false;
      return;
    }
    structure({UnitKind::kAlloc, true, true, delivered.errored(start, kAllocBytes), load_be64(bytes + start)}, out);
  }
  close_burst(out);
  map_active_ = false;
}

// PLOAM units up to the cut, after the map's; a map cut by truncation
// leaves none
void OnuPredictor::header(const DeliveredFrame& delivered, FramePrediction& out) {
  const uint32_t cut = uint32_t(delivered.bytes.size());
  const uint8_t* bytes = delivered.bytes.data();

  for (unsigned m = 0; m < out.ploam_count; ++m) {
    const uint32_t start = header_bytes(out.bwmap_len, m);
    if (start >= cut) return;
    PloamRx message;
    message.sfc = delivered.sfc;
    message.received_bytes = std::min<uint32_t>(kPloamBytes, cut - start);
    std::copy_n(bytes + start, message.received_bytes, message.bytes.begin());
    for (unsigned k = 0; k < kPloamUnits; ++k) {
      const uint32_t unit = start + 8 * k;
      if (unit + 8 > cut) {
        out.units.push_back({UnitKind::kPloam, k == 0, true, true, cut_unit(bytes, unit, cut)});
        message.cut = true;
        message.errored = true;
        break;
      }
      const bool errored = delivered.errored(unit, 8);
      out.units.push_back({UnitKind::kPloam, k == 0, k + 1 == kPloamUnits, errored, load_be64(bytes + unit)});
      message.errored = message.errored || errored;
    }

    const uint32_t onu_id = ploam_onu_id(message.bytes.data());
    const bool addressed = onu_id == kOnuIdBroadcast || (config_.onu_id_valid && onu_id == config_.onu_id);
    if (addressed && !(message.cut && !config_.keep_cut_ploam)) {
      if (fifo_.size() >= config_.ploam_depth) {
        message.dropped_full = true;
        ++out.events.ploam_dropped_full;
      } else {
        message.kept = true;
        ++out.events.ploam_received;
        if (message.errored) ++out.events.ploam_errored;
        fifo_.push_back(message);
      }
      out.ploams.push_back(message);
    }
    if (message.cut) return;
  }
}

// one allocation structure of the bandwidth map, as the parser gives it
void OnuPredictor::structure(const Unit& unit, FramePrediction& out) {
  out.units.push_back(unit);
  const HecResult decoded = hec_decode(unit.data);
  if (!decoded.valid || unit.errored) {
    ++out.events.alloc_fail;
    close_burst(out);
    return;
  }
  if (decoded.flipped) ++out.events.alloc_corrected;
  const Allocation allocation = allocation_of(decoded.field);
  const int tcont = alloc_lookup(config_, allocation.alloc_id);
  if (tcont < 0) {
    close_burst(out);
    return;
  }
  ++out.events.alloc_matched;
  if (allocation.fwi) ++out.events.fwi;

  if (allocation.start_time == kStartTimeChain) {
    if (!open_) {
      ++out.events.chain_orphan;
      return;
    }
    ++stats_.chained;
  } else {
    close_burst(out);
    open_ = true;
    burst_ = Burst();
    burst_.sfc = out.sfc;
    burst_.first = allocation;
    burst_.random_delay = config_.allocs[size_t(tcont)].random_delay;
  }
  // the allocations of the open burst take places while they wait
  if (queue_count_ + burst_.allocations >= config_.alloc_queue) burst_.queue_full = true;
  ++burst_.allocations;
  burst_.grant_sum += allocation.grant_size;
  BurstAllocation listed;
  listed.tcont = unsigned(tcont);
  listed.dbru = allocation.dbru;
  listed.ploamu = allocation.ploamu;
  listed.grant_size = allocation.grant_size;
  burst_.list.push_back(listed);
}

void OnuPredictor::close_burst(FramePrediction& out) {
  if (!open_) return;
  open_ = false;
  if (burst_.queue_full || fifo_count_ >= config_.descriptor_fifo) {
    if (burst_.queue_full) {
      ++out.events.allocs_dropped;
    } else {
      ++out.events.burst_dropped;
    }
    if (!config_.grants_held) ++stats_.ambiguous_drops;
    return;
  }
  ++fifo_count_;
  queue_count_ += burst_.allocations;

  const Allocation& first = burst_.first;
  const uint64_t unit = map_unit_words(config_.xgspon);
  BwmapGrant grant;
  grant.sfc_low = unsigned(burst_.sfc & 0xFF);
  grant.length = uint32_t(std::min<uint64_t>(0xFFFF, 2 + (first.ploamu ? 12 : 0) + unit * burst_.grant_sum));
  grant.profile = first.profile;
  grant.fec_on = (config_.fec_on >> first.profile) & 1;
  grant.seed = (burst_.sfc & kFieldMask) << 7 | (first.start_time & 0x7F);
  grant.sfc = burst_.sfc;
  grant.start_time = first.start_time;
  grant.random_delay = burst_.random_delay;
  grant.pair = bank_;
  grant.allocations = std::move(burst_.list);
  for (BurstAllocation& allocation : grant.allocations) allocation.pair = bank_;

  // the burst takes the pair in force as it closes
  uint64_t start = unit * first.start_time;
  if (burst_.random_delay) {
    grant.delay = pair_delay();
    start += grant.delay;
    ++out.events.sn_pair_used;
    if (grant.delay) ++stats_.delayed;
  }
  if (first.ploamu) {
    grant.pair_held = true;
    ++references_[bank_];
    ++stats_.held;
  }
  if (start > 0xFFFF) ++stats_.start_saturated;
  if (start >= config_.us_frame_words) ++stats_.past_frame;
  grant.start = uint32_t(std::min<uint64_t>(start, 0xFFFF));
  ++stats_.grants;
  if (grant.length == 0xFFFF) ++stats_.saturated;
  if (grant.fec_on) ++stats_.fec_on;
  out.grants.push_back(grant);
}

void OnuPredictor::payload(const DeliveredFrame& delivered, FramePrediction& out) {
  const uint32_t cut = uint32_t(delivered.bytes.size());
  const uint8_t* bytes = delivered.bytes.data();
  const uint32_t end = payload_end_bytes(config_.xgspon);
  uint32_t position = out.payload_start;

  // a header cut by truncation is never decoded
  while (end - position >= kXgemHeaderBytes && position + kXgemHeaderBytes <= cut) {
    if (delivered.errored(position, kXgemHeaderBytes)) {
      out.loss = Loss::kErrored;
      ++out.events.loss_errored;
      break;
    }
    const HecResult decoded = hec_decode(load_be64(bytes + position));
    if (!decoded.valid) {
      out.loss = Loss::kHec;
      ++out.events.loss_hec;
      break;
    }
    if (decoded.flipped) ++out.events.hdr_corrected;
    const XgemHeader header = xgem_header_of(decoded.field);
    const uint32_t size = xgem_size(header.pli, config_.xgspon);
    if (size > end - position) {
      out.loss = Loss::kPli;
      ++out.events.loss_pli;
      break;
    }

    bool omci = false;
    unsigned key_type = kKeyNone;
    const bool enabled = port_lookup(config_, header.port_id, omci, key_type);
    if (header.port_id == kPortIdle) {
      ++out.events.frame_idle;
    } else if (!enabled) {
      ++out.events.frame_other_port;
    } else {
      XgemRx xgem;
      xgem.header = header;
      xgem.omci = omci;
      xgem.key_type = key_type;
      xgem.sfc = delivered.sfc;
      xgem.hdr_word = position / 4;
      const uint32_t first = position + kXgemHeaderBytes;
      const uint32_t available = std::min(header.pli, cut - first);
      xgem.payload.assign(bytes + first, bytes + first + available);
      xgem.truncated = available < header.pli;
      for (uint32_t cw = first / kRsK; available && cw <= (first + available - 1) / kRsK; ++cw) {
        if (delivered.uncorrectable[cw]) {
          xgem.first_errored = std::max(cw * kRsK, first) - first;
          break;
        }
      }
      xgem.errored = xgem.truncated || xgem.errored_by(available);
      ++out.events.frame_delivered;
      if (xgem.errored) ++out.events.frame_errored;
      out.xgem.push_back(std::move(xgem));
    }
    position += size;
  }
  if (out.loss != Loss::kNone) out.loss_word = position / 4;
}

// registers

std::array<uint64_t, 21> counter_registers(const EventCounts& c) {
  return {c.frame_ok,        c.hlend_corrected, c.hlend_fail,       c.alloc_corrected, c.alloc_fail,
          c.alloc_matched,   c.chain_orphan,    c.fwi,              c.burst_dropped,   c.allocs_dropped,
          c.ploam_received,  c.ploam_errored,   c.ploam_dropped_full, c.frame_delivered, c.frame_errored,
          c.frame_idle,      c.frame_other_port, c.hdr_corrected,   c.loss_hec,         c.loss_errored,
          c.loss_pli};
}

uint32_t irq_bits(const EventCounts& c) {
  return uint32_t(c.hlend_fail > 0) << 0 | uint32_t(c.ploam_received > 0) << 1 | uint32_t(c.ploam_errored > 0) << 2 |
         uint32_t(c.ploam_dropped_full > 0) << 3 | uint32_t(c.alloc_fail > 0) << 4 | uint32_t(c.chain_orphan > 0) << 5 |
         uint32_t(c.fwi > 0) << 6 | uint32_t(c.burst_dropped > 0) << 7 | uint32_t(c.allocs_dropped > 0) << 8 |
         uint32_t(c.loss_hec + c.loss_errored + c.loss_pli > 0) << 9 |
         uint32_t(c.frame_errored > 0) << 10 | uint32_t(c.sn_pair_used > 0) << 17 | uint32_t(c.key_drops() > 0) << 18;
}

std::array<uint64_t, 7> decrypt_registers(const EventCounts& c) {
  return {c.frame_decrypted[0], c.frame_decrypted[1], c.frame_decrypted[2], c.frame_decrypted[3],
          c.drop_key_reserved,  c.drop_key_invalid,   c.drop_key_type};
}

EventCounts port_totals(const EventCounts& receiver, const EventCounts& port) {
  EventCounts totals = receiver;
  totals.frame_delivered = port.frame_delivered;
  totals.frame_errored = port.frame_errored;
  totals.frame_decrypted = port.frame_decrypted;
  totals.drop_key_reserved = port.drop_key_reserved;
  totals.drop_key_invalid = port.drop_key_invalid;
  totals.drop_key_type = port.drop_key_type;
  return totals;
}

// decryption stage

const char* outcome_name(KeyOutcome outcome) {
  switch (outcome) {
    case KeyOutcome::kClear:
      return "clear";
    case KeyOutcome::kDecrypted:
      return "decrypted";
    case KeyOutcome::kDropReserved:
      return "drop_key_reserved";
    case KeyOutcome::kDropType:
      return "drop_key_type";
    case KeyOutcome::kDropInvalid:
      return "drop_key_invalid";
  }
  return "?";
}

KeyDecision key_decision(unsigned key_index, unsigned key_type, const KeySlots& slots) {
  KeyDecision decision;
  key_type &= 3;
  if (key_index == 0) return decision;
  if (key_index == kKeyIndexReserved) {
    decision.outcome = KeyOutcome::kDropReserved;
    return decision;
  }
  if (key_type == kKeyNone || key_type == kKeyReserved) {
    decision.outcome = KeyOutcome::kDropType;
    return decision;
  }
  decision.slot = key_slot(key_type, key_index);
  if (!slots[decision.slot].valid) {
    decision.outcome = KeyOutcome::kDropInvalid;
    return decision;
  }
  decision.outcome = KeyOutcome::kDecrypted;
  decision.key = slots[decision.slot].key;
  return decision;
}

XgemRx decrypt_frame(const XgemRx& frame, const KeyDecision& decision) {
  XgemRx out = frame;
  if (decision.outcome == KeyOutcome::kDecrypted) {
    out.payload = aes::xgem_crypt(decision.key, frame.sfc, frame.hdr_word, frame.payload);
  }
  return out;
}

void count_outcome(const XgemRx& frame, const KeyDecision& decision, EventCounts& counts) {
  switch (decision.outcome) {
    case KeyOutcome::kDropReserved:
      ++counts.drop_key_reserved;
      return;
    case KeyOutcome::kDropType:
      ++counts.drop_key_type;
      return;
    case KeyOutcome::kDropInvalid:
      ++counts.drop_key_invalid;
      return;
    case KeyOutcome::kDecrypted:
      ++counts.frame_decrypted[decision.slot];
      break;
    case KeyOutcome::kClear:
      break;
  }
  ++counts.frame_delivered;
  if (frame.errored) ++counts.frame_errored;
}

FramePrediction at_port(const FramePrediction& receiver, const KeySlots& slots) {
  FramePrediction out = receiver;
  out.xgem.clear();
  out.events.frame_delivered = 0;
  out.events.frame_errored = 0;
  for (const XgemRx& frame : receiver.xgem) {
    const KeyDecision decision = key_decision(frame.header.key_index, frame.key_type, slots);
    count_outcome(frame, decision, out.events);
    if (!decision.dropped()) out.xgem.push_back(decrypt_frame(frame, decision));
  }
  return out;
}

void KeySlotHistory::commit(uint64_t cycle, unsigned slot, bool valid, const aes::Key& key) {
  if (slot >= kKeySlots) throw std::invalid_argument("xgtc: key slot");
  if (cycle + 1 < versions_.back().first) throw std::invalid_argument("xgtc: key commits out of cycle order");
  KeySlots slots = versions_.back().second;
  slots[slot].valid = valid;
  slots[slot].key = valid ? key : aes::Key{};
  if (versions_.back().first == cycle + 1) {
    versions_.back().second = slots;
  } else {
    versions_.emplace_back(cycle + 1, slots);
  }
}

void KeySlotHistory::line_reset(uint64_t cycle) {
  for (unsigned slot = 0; slot < kKeySlots; ++slot) clear(cycle, slot);
}

const KeySlots& KeySlotHistory::at(uint64_t stage_cycle) const {
  size_t i = versions_.size() - 1;
  while (i > 0 && versions_[i].first > stage_cycle) --i;
  return versions_[i].second;
}

std::vector<const KeySlots*> KeySlotHistory::during(uint64_t first, uint64_t last) const {
  std::vector<const KeySlots*> out;
  if (first > last) return out;
  for (size_t i = 0; i < versions_.size(); ++i) {
    const uint64_t start = versions_[i].first;
    const uint64_t end = i + 1 < versions_.size() ? versions_[i + 1].first - 1 : UINT64_MAX;
    if (start <= last && end >= first) out.push_back(&versions_[i].second);
  }
  return out;
}

std::string decrypt_dump_line(uint64_t sfc, uint32_t hdr_word, const aes::Key& key,
                              const std::vector<uint8_t>& ciphertext, const std::vector<uint8_t>& delivered) {
  char head[48];
  std::snprintf(head, sizeof head, "%013llx %u ", static_cast<unsigned long long>(sfc & kFieldMask), hdr_word);
  return std::string(head) + aes::to_hex(key) + " " + aes::to_hex(ciphertext.data(), ciphertext.size()) + " " +
         aes::to_hex(delivered.data(), delivered.size());
}

// XGEM stream scoreboard

bool XgemUser::operator==(const XgemUser& o) const {
  return port_id == o.port_id && key_index == o.key_index && options == o.options && lf == o.lf && omci == o.omci &&
         errored == o.errored && sfc == o.sfc && hdr_word == o.hdr_word;
}

std::string XgemUser::describe() const {
  std::ostringstream out;
  out << std::hex << "port_id 0x" << port_id << " key_index " << key_index << " options 0x" << options << " lf "
      << lf << " omci " << omci << " errored " << errored << " sfc 0x" << sfc << std::dec << " hdr_word " << hdr_word;
  return out.str();
}

XgemUser user_of(const XgemRx& frame) {
  XgemUser user;
  user.port_id = frame.header.port_id;
  user.key_index = frame.header.key_index;
  user.options = frame.header.options;
  user.lf = frame.header.lf;
  user.omci = frame.omci;
  user.errored = frame.errored;
  user.sfc = frame.sfc;
  user.hdr_word = frame.hdr_word;
  return user;
}

void XgemStreamChecker::expect(const FramePrediction& frame) {
  for (const XgemRx& xgem : frame.xgem) {
    if (xgem.payload.empty() && !xgem.truncated && !zero_pli_beat_) continue;
    expected_.push_back(xgem);
  }
  while (slots_ && !waiting_.empty() && match(waiting_.front())) waiting_.pop_front();
}

void XgemStreamChecker::set_dump(const std::string& path) {
  dump_ = std::make_shared<std::ofstream>(path);
  if (!*dump_) throw std::runtime_error("xgem stream: cannot write " + path);
}

void XgemStreamChecker::fail(const std::string& what) {
  if (errors_.size() < 20) errors_.push_back("xgem stream: " + what);
}

void XgemStreamChecker::beat(uint64_t data, uint32_t keep, bool last, const XgemUser& user) {
  beat(data, keep, last, user, UINT64_MAX);
}

// without a cycle the stage takes the slots as they stand last
void XgemStreamChecker::beat(uint64_t data, uint32_t keep, bool last, const XgemUser& user, uint64_t cycle) {
  packet_.push_back({data, keep, user, cycle});
  if (!last) return;
  if (slots_) {
    waiting_.push_back(std::move(packet_));
    while (!waiting_.empty() && match(waiting_.front())) waiting_.pop_front();
  } else {
    compare(packet_);
  }
  packet_.clear();
}

void XgemStreamChecker::compare(const std::vector<Beat>& packet) {
  if (expected_.empty()) {
    fail("frame " + std::to_string(checked_) + " (hdr_word " + std::to_string(packet[0].user.hdr_word) +
         "): no frame expected, got " + packet[0].user.describe());
    ++checked_;
    return;
  }
  const XgemRx want = expected_.front();
  expected_.pop_front();
  compare(packet, want);
}

namespace {

uint64_t stage_cycle_of(uint64_t port_cycle) {
  if (port_cycle == UINT64_MAX) return UINT64_MAX;
  return port_cycle >= kDecryptLatency ? port_cycle - kDecryptLatency : 0;
}

}  // namespace

// Decides the packet when its frame is expected, and returns false to keep
// it waiting when it is not yet.
bool XgemStreamChecker::match(const std::vector<Beat>& packet) {
  const XgemUser& user = packet[0].user;
  size_t index = 0;
  for (; index < expected_.size(); ++index) {
    if (expected_[index].sfc == user.sfc && expected_[index].hdr_word == user.hdr_word) break;
  }
  if (index == expected_.size()) {
    // a later header of the same XGTC frame is expected, so this one never will be
    bool later = false;
    for (const XgemRx& frame : expected_) later = later || (frame.sfc == user.sfc && frame.hdr_word > user.hdr_word);
    if (!later && waiting_.size() <= 4096) return false;
    fail("frame " + std::to_string(checked_) + " (hdr_word " + std::to_string(user.hdr_word) +
         "): no frame expected, got " + user.describe());
    ++checked_;
    return true;
  }

  const uint64_t stage = stage_cycle_of(packet[0].cycle);
  drop_until(index, stage == 0 ? 0 : stage - 1);
  const XgemRx want = expected_.front();
  expected_.pop_front();
  // the next frame starts at the stage after this one's last beat
  last_stage_cycle_ = std::max(stage, stage_cycle_of(packet.back().cycle));
  any_decided_ = true;
  const KeyDecision decision = key_decision(want.header.key_index, want.key_type, slots_->at(stage));
  if (decision.dropped()) {
    fail("frame " + std::to_string(checked_) + " (hdr_word " + std::to_string(user.hdr_word) + ") delivered, but " +
         outcome_name(decision.outcome) + " with the slots of stage cycle " + std::to_string(stage) + ": " +
         user.describe());
    ++checked_;
    return true;
  }
  const XgemRx out = decrypt_frame(want, decision);
  compare(packet, out);
  count_outcome(want, decision, port_);
  ++outcomes_[decision.outcome];
  if (dump_ && decision.outcome == KeyOutcome::kDecrypted) {
    const unsigned lanes = unsigned(width_ / 8);
    std::vector<uint8_t> delivered;
    for (const Beat& beat : packet) {
      for (unsigned lane = 0; lane < lanes; ++lane) {
        if (!(beat.keep >> (lanes - 1 - lane) & 1)) continue;
        delivered.push_back(uint8_t(beat.data >> (width_ - 8 - 8 * int(lane))));
      }
    }
    *dump_ << decrypt_dump_line(want.sfc, want.hdr_word, decision.key, want.payload, delivered) << "\n";
  }
  return true;
}

// The first `count` expected frames left no packet, so each must be dropped
// under the slots of some cycle after the last packet and up to
// `last_stage_cycle`.
void XgemStreamChecker::drop_until(size_t count, uint64_t last_stage_cycle) {
  const uint64_t first = !any_decided_ ? 0 : last_stage_cycle_ == UINT64_MAX ? UINT64_MAX : last_stage_cycle_ + 1;
  std::vector<const KeySlots*> candidates = slots_->during(first, std::max(first, last_stage_cycle));
  for (size_t i = 0; i < count; ++i) {
    const XgemRx want = expected_.front();
    expected_.pop_front();
    KeyDecision dropped;
    bool droppable = false;
    for (const KeySlots* slots : candidates) {
      const KeyDecision decision = key_decision(want.header.key_index, want.key_type, *slots);
      if (decision.dropped()) {
        dropped = decision;
        droppable = true;
        break;
      }
    }
    if (!droppable) {
      fail("frame of " + user_of(want).describe() + " not delivered, and the stage does not drop it");
      continue;
    }
    count_outcome(want, dropped, port_);
    ++outcomes_[dropped.outcome];
  }
}

void XgemStreamChecker::settle(uint64_t cycle) {
  if (!slots_) return;
  while (!waiting_.empty() && match(waiting_.front())) waiting_.pop_front();
  if (!waiting_.empty()) return;
  const uint64_t stage = stage_cycle_of(cycle);
  drop_until(expected_.size(), stage);
  last_stage_cycle_ = any_decided_ ? std::max(last_stage_cycle_, stage) : stage;
  any_decided_ = true;
}

size_t XgemStreamChecker::line_reset() {
  while (slots_ && !waiting_.empty() && match(waiting_.front())) waiting_.pop_front();
  for (const std::vector<Beat>& packet : waiting_) {
    fail("frame " + std::to_string(checked_) + " (hdr_word " + std::to_string(packet[0].user.hdr_word) +
         "): no frame expected before the line reset, got " + packet[0].user.describe());
    ++checked_;
  }
  const size_t lost = expected_.size();
  expected_.clear();
  waiting_.clear();
  packet_.clear();
  any_decided_ = false;
  last_stage_cycle_ = 0;
  port_ = EventCounts();
  return lost;
}

void XgemStreamChecker::compare(const std::vector<Beat>& packet, const XgemRx& want) {
  const unsigned lanes = unsigned(width_ / 8);
  const uint32_t full = (1u << lanes) - 1;
  const std::string at = "frame " + std::to_string(checked_) + " (hdr_word " + std::to_string(packet[0].user.hdr_word) + "): ";
  ++checked_;

  // kept bytes in order: each beat keeps a leading run, and after a beat
  // that is not full only empty ones follow
  std::vector<uint8_t> bytes;
  bool ended = false;
  for (size_t i = 0; i < packet.size(); ++i) {
    const uint32_t keep = packet[i].keep & full;
    const bool leading = keep == 0 || ((keep + (keep & (~keep + 1))) & full) == 0;
    if (!leading || (ended && keep != 0)) {
      fail(at + "TKEEP " + std::to_string(keep) + " on beat " + std::to_string(i));
      return;
    }
    ended = ended || keep != full;
    for (unsigned lane = 0; lane < lanes; ++lane) {
      const uint8_t byte = uint8_t(packet[i].data >> (width_ - 8 - 8 * int(lane)));
      if (keep >> (lanes - 1 - lane) & 1) {
        bytes.push_back(byte);
      } else if (byte != 0) {
        fail(at + "byte " + std::to_string(lane) + " of beat " + std::to_string(i) + " is not kept and not 0");
        return;
      }
    }

    // TUSER, with errored as far as this beat
    XgemUser user = user_of(want);
    user.errored = want.errored_by(uint32_t(bytes.size())) || (want.truncated && i + 1 == packet.size());
    if (!(packet[i].user == user)) {
      fail(at + "TUSER on beat " + std::to_string(i) + ": " + packet[i].user.describe() + ", expected " + user.describe());
      return;
    }
  }
  if (bytes != want.payload) {
    fail(at + "payload of " + std::to_string(bytes.size()) + " bytes differs from the " +
         std::to_string(want.payload.size()) + " expected");
    return;
  }

  // whole frames leave exactly the predicted beats, and a truncated one at
  // most one beat more
  if (!want.truncated) {
    const std::vector<XgemBeat> beats = want.beats(width_, zero_pli_beat_);
    bool same = beats.size() == packet.size();
    for (size_t i = 0; same && i < beats.size(); ++i) same = (packet[i].keep & full) == beats[i].keep;
    if (!same) fail(at + std::to_string(packet.size()) + " beats, expected " + std::to_string(beats.size()));
  } else if (packet.size() > (want.payload.size() + lanes - 1) / lanes + 1) {
    fail(at + "truncated frame has " + std::to_string(packet.size()) + " beats");
  }
}

void XgemStreamChecker::finish() {
  if (!packet_.empty()) fail("stream ended inside a frame");
  if (slots_) {
    while (!waiting_.empty() && match(waiting_.front())) waiting_.pop_front();
    for (const std::vector<Beat>& packet : waiting_) {
      fail("frame " + std::to_string(checked_) + " (hdr_word " + std::to_string(packet[0].user.hdr_word) +
           "): no frame expected, got " + packet[0].user.describe());
      ++checked_;
    }
    waiting_.clear();
    settle(UINT64_MAX);
    if (dump_) dump_->flush();
  }
  if (!expected_.empty()) {
    fail(std::to_string(expected_.size()) + " expected frames not delivered, first " + user_of(expected_.front()).describe());
  }
}

// grant descriptor scoreboard

void GrantChecker::fail(const std::string& what) {
  if (errors_.size() < 20) errors_.push_back("grant descriptors: " + what);
}

void GrantChecker::expect(const FramePrediction& frame) {
  for (const BwmapGrant& grant : frame.grants) expected_.push_back(grant);
  compare();
}

void GrantChecker::expect(const BwmapGrant& grant) {
  expected_.push_back(grant);
  compare();
}

void GrantChecker::edge(bool valid, bool ready, const std::array<uint32_t, 4>& words) {
  if (offered_ && valid && words != offer_) fail("descriptor " + std::to_string(taken_) + " changed while offered");
  offered_ = valid && !ready;
  offer_ = words;
  if (!valid || !ready) return;
  BwmapGrant grant = BwmapGrant::unpack(words);
  seen_.push_back(grant);
  ++taken_;
  ++taken_since_reset_;
  compare();
}

void GrantChecker::compare() {
  while (!seen_.empty() && !expected_.empty()) {
    BwmapGrant want = expected_.front();
    want.tag = unsigned(checked_ & 0xFF);
    const BwmapGrant& got = seen_.front();
    if (!(got == want)) fail("descriptor " + std::to_string(checked_) + ": " + got.describe() + ", model " + want.describe());
    expected_.pop_front();
    seen_.pop_front();
    ++checked_;
  }
  if (seen_.size() > 4096) fail(std::to_string(seen_.size()) + " descriptors taken that the model has not predicted");
}

void GrantChecker::line_reset() {
  for (const BwmapGrant& grant : seen_) fail("descriptor taken before the line reset and never predicted: " + grant.describe());
  seen_.clear();
  expected_.clear();
  checked_ = 0;
  taken_since_reset_ = 0;
  offered_ = false;
}

void GrantChecker::finish(size_t held) {
  if (!seen_.empty()) fail(std::to_string(seen_.size()) + " descriptors taken that the model never predicted, first " + seen_.front().describe());
  if (expected_.size() != held) {
    fail(std::to_string(expected_.size()) + " predicted descriptors not taken, " + std::to_string(held) + " expected to wait" +
         (expected_.empty() ? std::string() : ", first " + expected_.front().describe()));
  }
}

// what the OLT meant

Intended intended(const XgtcFrame& frame, const XgtcFrameSpec& spec, const OnuConfig& config) {
  Intended result;
  const unsigned hlend_flips = unsigned(__builtin_popcount(spec.hlend_flip));
  if (hlend_flips > 3) throw std::invalid_argument("intended: more than three HLend flips");
  if (hlend_flips == 3) {
    result.events.hlend_fail = 1;
    return result;
  }
  result.events.frame_ok = 1;
  result.events.hlend_corrected = hlend_flips ? 1 : 0;

  // the bandwidth map's events; a structure with three flips is detected
  if (spec.xgspon != config.xgspon) throw std::invalid_argument("intended: frame and configuration of two modes");
  bool open = false;
  for (const Allocation& allocation : spec.bwmap) {
    const unsigned flips = unsigned(__builtin_popcountll(allocation.flip));
    if (flips > 3) throw std::invalid_argument("intended: more than three allocation flips");
    if (flips == 3) {
      ++result.events.alloc_fail;
      open = false;
      continue;
    }
    if (flips) ++result.events.alloc_corrected;
    if (alloc_lookup(config, allocation.alloc_id) < 0) {
      open = false;
      continue;
    }
    ++result.events.alloc_matched;
    if (allocation.fwi) ++result.events.fwi;
    if (allocation.start_time != kStartTimeChain) {
      open = true;
    } else if (!open) {
      ++result.events.chain_orphan;
    }
  }

  for (const PloamMessage& message : spec.ploams) {
    uint32_t onu_id = ploam_onu_id(message.data());
    if (onu_id == kOnuIdBroadcast || (config.onu_id_valid && onu_id == config.onu_id)) ++result.events.ploam_received;
  }

  for (const PlacedXgem& xgem : frame.xgem) {
    const unsigned flips = unsigned(__builtin_popcountll(xgem.flip));
    if (flips > 3) throw std::invalid_argument("intended: more than three header flips");
    if (flips == 3) {
      ++result.events.loss_hec;
      break;
    }
    if (flips) ++result.events.hdr_corrected;
    if (xgem.pli_override >= 0) {
      if (xgem.offset + xgem_size(uint32_t(xgem.pli_override), spec.xgspon) > payload_end_bytes(spec.xgspon)) {
        ++result.events.loss_pli;
        break;
      }
      if (uint32_t(xgem.pli_override) != xgem.header.pli) throw std::invalid_argument("intended: wrong PLI inside the payload");
    }
    if (xgem.header.port_id == kPortIdle) {
      ++result.events.frame_idle;
      continue;
    }
    bool omci = false;
    if (!port_lookup(config, xgem.header.port_id, omci)) {
      ++result.events.frame_other_port;
      continue;
    }
    ++result.events.frame_delivered;
    result.delivered.push_back(&xgem);
  }
  return result;
}

Intended intended(const XgtcFrame& frame, const XgtcFrameSpec& spec, const OnuConfig& config, const KeySlots& slots) {
  const Intended receiver = intended(frame, spec, config);
  Intended result;
  result.events = receiver.events;
  result.events.frame_delivered = 0;
  for (const PlacedXgem* xgem : receiver.delivered) {
    bool omci = false;
    unsigned key_type = kKeyNone;
    port_lookup(config, xgem->header.port_id, omci, key_type);
    const KeyDecision decision = key_decision(xgem->header.key_index, key_type, slots);
    XgemRx rx;
    count_outcome(rx, decision, result.events);
    if (decision.dropped()) continue;
    result.delivered.push_back(xgem);
    result.decisions.push_back(decision);
  }
  return result;
}

}  // namespace xgtc
}  // namespace hbl_model
