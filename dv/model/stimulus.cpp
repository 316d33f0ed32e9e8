#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <utility>

#include "hbl_model.h"

namespace hbl_model {

// OLT frame generator

void LineStream::add_noise(uint64_t bits) {
  while (bits >= 64) {
    bits_.append(rng_(), 64);
    bits -= 64;
  }
  if (bits) bits_.append(rng_(), unsigned(bits));
}

const TxFrame& LineStream::add_frame(const FrameSpec& spec) {
  std::vector<uint8_t> payload(kPayloadBytes);
  for (uint64_t i = 0; i < kPayloadBytes; i += 8) {
    uint64_t value = rng_();
    for (uint64_t j = 0; j < 8 && i + j < kPayloadBytes; ++j) payload[i + j] = uint8_t(value >> (8 * j));
  }
  return place_frame(spec, std::move(payload));
}

const TxFrame& LineStream::add_frame(const FrameSpec& spec, const std::vector<uint8_t>& payload) {
  if (payload.size() != kPayloadBytes) throw std::invalid_argument("frame payload size");
  return place_frame(spec, payload);
}

const TxFrame& LineStream::place_frame(const FrameSpec& spec, std::vector<uint8_t> payload) {
  TxFrame frame;
  frame.line_bit = bits_.size();
  frame.spec = spec;
  frame.payload = std::move(payload);

  // psbd
  std::vector<uint8_t> bytes(kFrameBytes);
  uint64_t fields[3] = {kPsync ^ spec.psync_flip, hec_encode(spec.sfc) ^ kPsbdMask ^ spec.sfc_flip,
                        hec_encode(spec.ponid) ^ kPsbdMask ^ spec.ponid_flip};
  for (int f = 0; f < 3; ++f) {
    for (int b = 0; b < 8; ++b) bytes[f * 8 + b] = uint8_t(fields[f] >> (56 - 8 * b));
  }

  // codewords, errors, scrambling
  for (unsigned cw = 0; cw < kCodewords; ++cw) {
    uint8_t* out = &bytes[kPsbdBytes + cw * kRsN];
    std::copy_n(&frame.payload[uint64_t(cw) * kRsK], kRsK, out);
    rs_encode(out, out + kRsK);
  }
  for (const SymbolError& error : spec.errors) {
    if (error.codeword >= kCodewords || error.position >= kRsN) throw std::out_of_range("symbol error position");
    bytes[kPsbdBytes + error.codeword * kRsN + error.position] ^= error.value;
  }
  std::vector<uint8_t> key = keystream_bytes(spec.sfc);
  for (uint64_t i = 0; i < key.size(); ++i) bytes[kPsbdBytes + i] ^= key[i];

  uint64_t start = bits_.size();
  bits_.append_bytes(bytes.data(), bytes.size());
  for (const Decoy& decoy : spec.decoys) {
    if (decoy.bit < kPsbdBits || decoy.bit + 64 > kFrameBits) throw std::out_of_range("decoy position");
    bits_.overwrite(start + decoy.bit, kPsync ^ decoy.flip, 64);
  }
  frames_.push_back(std::move(frame));
  return frames_.back();
}

void LineStream::add_frames(unsigned count, uint64_t first_sfc, uint64_t ponid, unsigned errors_per_codeword) {
  for (unsigned i = 0; i < count; ++i) {
    FrameSpec spec;
    spec.sfc = (first_sfc + i) & kFieldMask;
    spec.ponid = ponid;
    for (unsigned cw = 0; errors_per_codeword && cw < kCodewords; ++cw) {
      auto errors = random_symbol_errors(rng_, cw, errors_per_codeword);
      spec.errors.insert(spec.errors.end(), errors.begin(), errors.end());
    }
    add_frame(spec);
  }
}

const TxFrame* LineStream::frame_at(uint64_t line_bit) const {
  auto it = std::lower_bound(frames_.begin(), frames_.end(), line_bit,
                             [](const TxFrame& frame, uint64_t bit) { return frame.line_bit < bit; });
  if (it == frames_.end() || it->line_bit != line_bit) return nullptr;
  return &*it;
}

std::vector<SymbolError> random_symbol_errors(std::mt19937_64& rng, unsigned codeword, unsigned count) {
  std::vector<unsigned> positions(kRsN);
  for (unsigned i = 0; i < kRsN; ++i) positions[i] = i;
  std::vector<SymbolError> errors;
  for (unsigned i = 0; i < count && i < kRsN; ++i) {
    unsigned pick = i + unsigned(rng() % (kRsN - i));
    std::swap(positions[i], positions[pick]);
    errors.push_back({codeword, positions[i], uint8_t(1 + rng() % 255)});
  }
  return errors;
}

// SerDes

Serdes::Serdes(const LineStream& line, int width, unsigned offset, uint64_t seed)
    : line_(line), width_(width), offset_(offset), rng_(seed) {
  if (width != 32 && width != 64) throw std::invalid_argument("serdes width");
  if (offset >= unsigned(width)) throw std::invalid_argument("serdes offset");
}

void Serdes::start() {
  started_ = true;
  words_ = 0;
  cursor_ = -int64_t(offset_);
}

uint64_t Serdes::word_of(uint64_t line_bit) const {
  int64_t cursor = started_ ? cursor_ : -int64_t(offset_);
  return words_ + uint64_t((int64_t(line_bit) - cursor) / width_);
}

unsigned Serdes::offset_of(uint64_t line_bit) const {
  int64_t cursor = started_ ? cursor_ : -int64_t(offset_);
  return unsigned((int64_t(line_bit) - cursor) % width_);
}

void Serdes::add_loss(uint64_t word, uint64_t count, Loss kind, bool flat_value) {
  losses_.push_back({word, count, kind, flat_value});
}

void Serdes::add_burst(uint64_t word, unsigned bit, unsigned length) { bursts_.push_back({word, bit, length}); }

void Serdes::add_drop(uint64_t word, unsigned bits) { drops_.push_back({word, bits}); }

void Serdes::slip_pulse(uint64_t cycle) { pending_slips_.push_back(cycle + slip_latency_); }

// The boundary moves back by the slips since the last multiple of W, so the
// bits that they skipped come again.
void Serdes::line_reset() {
  pending_slips_.clear();
  if (started_) cursor_ -= int64_t(phase_);
  phase_ = 0;
}

bool Serdes::exhausted() const { return started_ && cursor_ >= int64_t(line_.bits().size()); }

RxWord Serdes::next(uint64_t cycle) {
  RxWord word;
  word.cycle = cycle;
  uint64_t mask = width_ == 64 ? ~uint64_t(0) : (uint64_t(1) << width_) - 1;

  // slips requested by the block. Each moves the word boundary one bit
  // later, and the one that brings the count to a multiple of W returns the
  // latency to that of no slip, so the last W - 1 bits come again.
  while (!pending_slips_.empty() && pending_slips_.front() <= cycle) {
    pending_slips_.pop_front();
    ++slips_;
    phase_ = (phase_ + 1) % unsigned(width_);
    if (started_) cursor_ += phase_ ? 1 : 1 - int64_t(width_);
  }

  if (!started_) {
    word.data = rng_() & mask;
    return word;
  }
  for (const auto& drop : drops_) {
    if (drop.first == words_) cursor_ += drop.second;
  }

  // line bits, random past the end of the line and in the offset bits
  uint64_t data = 0;
  const BitString& bits = line_.bits();
  uint64_t fill = rng_();
  word.line_bit = cursor_;
  if (cursor_ >= 0 && uint64_t(cursor_) + uint64_t(width_) <= bits.size()) {
    data = bits.bits(uint64_t(cursor_), unsigned(width_));
  } else {
    for (int i = 0; i < width_; ++i) {
      int64_t position = cursor_ + i;
      bool value = (position >= 0 && uint64_t(position) < bits.size()) ? bits.bit(uint64_t(position))
                                                                       : ((fill >> (i & 63)) & 1);
      data = (data << 1) | uint64_t(value);
    }
  }
  cursor_ += width_;

  // random bit errors
  if (ber_ > 0) {
    if (next_error_ == UINT64_MAX) {
      std::geometric_distribution<uint64_t> gap(ber_);
      next_error_ = bits_out_ + gap(rng_);
    }
    while (next_error_ < bits_out_ + uint64_t(width_)) {
      data ^= uint64_t(1) << (width_ - 1 - int(next_error_ - bits_out_));
      std::geometric_distribution<uint64_t> gap(ber_);
      next_error_ += 1 + gap(rng_);
    }
  }
  bits_out_ += uint64_t(width_);

  // bursts of random bits
  for (const Burst& burst : bursts_) {
    const uint64_t first = burst.word * uint64_t(width_) + burst.bit;
    if (burst.length == 0 || first / uint64_t(width_) > words_ ||
        (first + burst.length - 1) / uint64_t(width_) < words_) {
      continue;
    }
    for (unsigned i = 0; i < burst.length; ++i) {
      uint64_t position = burst.word * uint64_t(width_) + burst.bit + i;
      if (position / uint64_t(width_) != words_) continue;
      int bit = int(position % uint64_t(width_));
      data ^= uint64_t(rng_() & 1) << (width_ - 1 - bit);
    }
  }

  // signal loss
  for (const Span& span : losses_) {
    if (words_ < span.word || words_ >= span.word + span.count) continue;
    if (span.kind != Loss::kFlat) word.sd = false;
    if (span.kind == Loss::kSdLow) {
      data = rng_();
    } else {
      data = span.value ? ~uint64_t(0) : 0;
    }
    word.line_bit = kNoLine;
  }

  word.data = data & mask;
  ++words_;
  return word;
}

}  // namespace hbl_model
