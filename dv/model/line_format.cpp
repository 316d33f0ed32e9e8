#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "hbl_model.h"

namespace hbl_model {

namespace {

// field tables

struct GfTables {
  uint8_t exp[512];
  uint8_t log[256];
  GfTables() {
    unsigned x = 1;
    for (int i = 0; i < 255; ++i) {
      exp[i] = uint8_t(x);
      log[x] = uint8_t(i);
      x <<= 1;
      if (x & 0x100) x ^= 0x11D;
    }
    for (int i = 255; i < 512; ++i) exp[i] = exp[i - 255];
    log[0] = 0;
  }
};

const GfTables& gf() {
  static const GfTables tables;
  return tables;
}

// generator polynomial, highest power first, gen[0] = 1

struct RsGenerator {
  uint8_t coef[kRsParity + 1];
  RsGenerator() {
    std::memset(coef, 0, sizeof coef);
    coef[0] = 1;
    unsigned degree = 0;
    for (unsigned i = 0; i < kRsParity; ++i) {
      uint8_t root = gf_pow_alpha(int(i));
      // multiply by (x + root)
      uint8_t next[kRsParity + 1] = {};
      for (unsigned j = 0; j <= degree; ++j) {
        next[j] ^= coef[j];
        next[j + 1] ^= gf_mul(coef[j], root);
      }
      ++degree;
      std::memcpy(coef, next, sizeof coef);
    }
  }
};

const RsGenerator& generator() {
  static const RsGenerator gen;
  return gen;
}

// Products of every symbol with the generator coefficients and with the
// syndrome roots. The encoder holds its 32 parity symbols in four 64-bit
// words, the first symbol in the top byte, so a feedback row is four words.
struct RsTables {
  uint64_t feedback[256][kRsParity / 8];
  uint8_t root[kRsParity][256];
  RsTables() {
    rs_feedback_rows(generator().coef, kRsParity, &feedback[0][0]);
    for (unsigned i = 0; i < kRsParity; ++i) {
      for (unsigned value = 0; value < 256; ++value) root[i][value] = gf_mul(uint8_t(value), gf_pow_alpha(int(i)));
    }
  }
};

const RsTables& rs_tables() {
  static const RsTables tables;
  return tables;
}

uint64_t load_be64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 8; ++i) value = (value << 8) | bytes[i];
  return value;
}

void store_be64(uint8_t* bytes, uint64_t value) {
  for (int i = 0; i < 8; ++i) bytes[i] = uint8_t(value >> (56 - 8 * i));
}

// HEC syndrome of the 64-bit structure: 12-bit remainder and overall parity

constexpr uint64_t kBchPoly = (1u << 12) | (1u << 10) | (1u << 8) | (1u << 5) | (1u << 4) | (1u << 3) | 1u;

uint64_t bch_remainder(uint64_t value, int top_bit) {
  for (int bit = top_bit; bit >= 12; --bit) {
    if ((value >> bit) & 1) value ^= kBchPoly << (bit - 12);
  }
  return value & 0xFFF;
}

unsigned hec_syndrome(uint64_t structure) {
  uint64_t remainder = bch_remainder(structure >> 1, 62);
  unsigned parity = unsigned(__builtin_popcountll(structure) & 1);
  return unsigned(remainder << 1) | parity;
}

struct HecTable {
  static constexpr uint64_t kNone = ~uint64_t(0);
  std::vector<uint64_t> pattern;
  HecTable() : pattern(1u << 13, kNone) {
    pattern[0] = 0;
    for (int i = 0; i < 64; ++i) {
      add(uint64_t(1) << i);
      for (int j = i + 1; j < 64; ++j) add((uint64_t(1) << i) | (uint64_t(1) << j));
    }
  }
  void add(uint64_t error) {
    unsigned key = hec_syndrome(error);
    if (pattern[key] != kNone) throw std::logic_error("hec: syndrome collision");
    pattern[key] = error;
  }
};

const HecTable& hec_table() {
  static const HecTable table;
  return table;
}

}  // namespace

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return gf().exp[gf().log[a] + gf().log[b]];
}

uint8_t gf_div(uint8_t a, uint8_t b) {
  if (b == 0) throw std::domain_error("gf: divide by zero");
  if (a == 0) return 0;
  return gf().exp[gf().log[a] + 255 - gf().log[b]];
}

uint8_t gf_pow_alpha(int exponent) {
  exponent %= 255;
  if (exponent < 0) exponent += 255;
  return gf().exp[exponent];
}

void rs_feedback_rows(const uint8_t* coef, unsigned parity, uint64_t* rows) {
  for (unsigned value = 0; value < 256; ++value) {
    for (unsigned word = 0; word < parity / 8; ++word) {
      uint64_t packed = 0;
      for (unsigned j = 8 * word; j < 8 * word + 8; ++j) packed = (packed << 8) | gf_mul(uint8_t(value), coef[j + 1]);
      rows[value * (parity / 8) + word] = packed;
    }
  }
}

// Reed-Solomon

void rs_encode(const uint8_t* data, uint8_t* parity) {
  static_assert(kRsParity == 32, "four parity words");
  const RsTables& tables = rs_tables();
  uint64_t r0 = 0, r1 = 0, r2 = 0, r3 = 0;
  for (unsigned i = 0; i < kRsK; ++i) {
    const uint64_t* row = tables.feedback[data[i] ^ unsigned(r0 >> 56)];
    r0 = ((r0 << 8) | (r1 >> 56)) ^ row[0];
    r1 = ((r1 << 8) | (r2 >> 56)) ^ row[1];
    r2 = ((r2 << 8) | (r3 >> 56)) ^ row[2];
    r3 = (r3 << 8) ^ row[3];
  }
  store_be64(parity, r0);
  store_be64(parity + 8, r1);
  store_be64(parity + 16, r2);
  store_be64(parity + 24, r3);
}

namespace {

// remainder of the received word divided by the generator, the coefficient
// of x^31 first: the parity of its data re-encoded, plus the parity received
std::array<uint8_t, kRsParity> rs_remainder(const uint8_t* codeword) {
  std::array<uint8_t, kRsParity> remainder;
  rs_encode(codeword, remainder.data());
  for (unsigned i = 0; i < kRsParity; ++i) remainder[i] ^= codeword[kRsK + i];
  return remainder;
}

bool all_zero(const std::array<uint8_t, kRsParity>& symbols) {
  for (uint8_t symbol : symbols) {
    if (symbol) return false;
  }
  return true;
}

}  // namespace

// Every root of the generator is a root of the word less its remainder, so
// the syndromes are those of the 32 remainder symbols.
std::array<uint8_t, kRsParity> rs_syndromes(const uint8_t* codeword) {
  const RsTables& tables = rs_tables();
  const std::array<uint8_t, kRsParity> remainder = rs_remainder(codeword);
  std::array<uint8_t, kRsParity> syndrome{};
  if (all_zero(remainder)) return syndrome;
  for (unsigned i = 0; i < kRsParity; ++i) {
    const uint8_t* times_root = tables.root[i];
    uint8_t value = 0;
    for (unsigned k = 0; k < kRsParity; ++k) value = times_root[value] ^ remainder[k];
    syndrome[i] = value;
  }
  return syndrome;
}

bool rs_syndrome_zero(const uint8_t* codeword) { return all_zero(rs_remainder(codeword)); }

RsResult rs_decode(uint8_t* codeword) {
  RsResult result;
  auto syndrome = rs_syndromes(codeword);
  bool zero = true;
  for (uint8_t s : syndrome) zero = zero && s == 0;
  if (zero) return result;

  // Berlekamp-Massey, polynomials lowest power first
  uint8_t locator[kRsParity + 1] = {1};
  uint8_t previous[kRsParity + 1] = {1};
  unsigned length = 0;
  unsigned shift = 1;
  uint8_t previous_discrepancy = 1;
  for (unsigned n = 0; n < kRsParity; ++n) {
    uint8_t discrepancy = syndrome[n];
    for (unsigned i = 1; i <= length; ++i) discrepancy ^= gf_mul(locator[i], syndrome[n - i]);
    if (discrepancy == 0) {
      ++shift;
      continue;
    }
    uint8_t scale = gf_div(discrepancy, previous_discrepancy);
    uint8_t saved[kRsParity + 1];
    std::memcpy(saved, locator, sizeof saved);
    for (unsigned i = 0; i + shift <= kRsParity; ++i) locator[i + shift] ^= gf_mul(scale, previous[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      std::memcpy(previous, saved, sizeof previous);
      previous_discrepancy = discrepancy;
      shift = 1;
    } else {
      ++shift;
    }
  }
  if (length > kRsT) {
    result.uncorrectable = true;
    return result;
  }

  // Chien search over all 255 positions of the unshortened code; term i is
  // locator[i] * alpha^(-i * j), kept as a logarithm and stepped by -i
  std::vector<unsigned> powers;
  const GfTables& field = gf();
  unsigned term_log[kRsParity + 1];
  for (unsigned i = 0; i <= length; ++i) term_log[i] = field.log[locator[i]];
  for (unsigned j = 0; j < 255; ++j) {
    uint8_t sum = 0;
    for (unsigned i = 0; i <= length; ++i) {
      if (locator[i] == 0) continue;
      sum ^= field.exp[term_log[i]];
      term_log[i] = term_log[i] >= i ? term_log[i] - i : term_log[i] + 255 - i;
    }
    if (sum == 0) powers.push_back(j);
  }
  if (powers.size() != length) {
    result.uncorrectable = true;
    return result;
  }
  for (unsigned j : powers) {
    if (j >= kRsN) {
      result.uncorrectable = true;
      return result;
    }
  }

  // Forney with first consecutive root alpha^0: e = X * omega(1/X) / locator'(1/X)
  uint8_t omega[kRsParity] = {};
  for (unsigned i = 0; i < kRsParity; ++i) {
    for (unsigned k = 0; k <= length && k <= i; ++k) omega[i] ^= gf_mul(syndrome[i - k], locator[k]);
  }
  uint8_t corrected[kRsN];
  std::memcpy(corrected, codeword, kRsN);
  for (unsigned j : powers) {
    uint8_t x = gf_pow_alpha(int(j));
    uint8_t x_inv = gf_pow_alpha(-int(j));
    uint8_t numerator = 0;
    uint8_t power = 1;
    for (unsigned i = 0; i < kRsParity; ++i) {
      numerator ^= gf_mul(omega[i], power);
      power = gf_mul(power, x_inv);
    }
    uint8_t denominator = 0;
    power = 1;
    for (unsigned i = 1; i <= length; i += 2) {
      denominator ^= gf_mul(locator[i], power);
      power = gf_mul(power, gf_mul(x_inv, x_inv));
    }
    if (denominator == 0) {
      result.uncorrectable = true;
      return result;
    }
    uint8_t value = gf_mul(x, gf_div(numerator, denominator));
    if (value == 0) {
      result.uncorrectable = true;
      return result;
    }
    corrected[kRsN - 1 - j] ^= value;
    result.corrected_bits += unsigned(__builtin_popcount(value));
  }

  // a locator that fits the syndromes but not the word is a decoding failure
  if (!rs_syndrome_zero(corrected)) {
    return RsResult{true, 0, 0};
  }
  std::memcpy(codeword, corrected, kRsN);
  result.corrected = length;
  return result;
}

// HEC

uint64_t hec_encode(uint64_t field) {
  field &= kFieldMask;
  uint64_t shifted = field << 12;
  uint64_t codeword = shifted | bch_remainder(shifted, 62);
  uint64_t parity = uint64_t(__builtin_popcountll(codeword) & 1);
  return (codeword << 1) | parity;
}

HecResult hec_decode(uint64_t structure) {
  HecResult result;
  uint64_t error = hec_table().pattern[hec_syndrome(structure)];
  if (error == HecTable::kNone) return result;
  result.valid = true;
  result.flipped = unsigned(__builtin_popcountll(error));
  result.field = ((structure ^ error) >> 13) & kFieldMask;
  return result;
}

// keystream

std::vector<uint8_t> keystream_bits(uint64_t sfc, uint64_t count) {
  std::vector<uint8_t> k(count);
  for (uint64_t n = 0; n < count; ++n) {
    if (n < 51) {
      k[n] = uint8_t((sfc >> (50 - n)) & 1);
    } else if (n < 58) {
      k[n] = 1;
    } else {
      k[n] = k[n - 39] ^ k[n - 58];
    }
  }
  return k;
}

// The recurrence reaches back 39 bits at the least, so 32 bits at a time
// come from two earlier 32-bit slices of the packed stream.
std::vector<uint8_t> keystream_bytes(uint64_t sfc) {
  const uint64_t count = kScrambledBits;
  std::vector<uint8_t> bytes(count / 8 + 8, 0);
  store_be64(bytes.data(), ((sfc & kFieldMask) << 13) | (uint64_t(0x7F) << 6));
  auto slice = [&bytes](uint64_t bit) {
    return uint32_t((load_be64(&bytes[bit >> 3]) << (bit & 7)) >> 32);
  };
  for (uint64_t n = 58; n < count; n += 32) {
    const uint64_t value = slice(n - 39) ^ slice(n - 58);
    uint8_t* at = &bytes[n >> 3];
    store_be64(at, load_be64(at) | ((value << 32) >> (n & 7)));
  }
  bytes.resize(count / 8);
  return bytes;
}

// bit string

void BitString::append(uint64_t value, unsigned count) {
  if (count == 0) return;
  const uint64_t start = size_;
  size_ += count;
  bytes_.resize((size_ + 7) / 8, 0);
  overwrite(start, value, count);
}

void BitString::append_bytes(const uint8_t* bytes, uint64_t count) {
  if ((size_ & 7) == 0) {
    bytes_.insert(bytes_.end(), bytes, bytes + count);
    size_ += count * 8;
    return;
  }
  for (uint64_t i = 0; i < count; ++i) append(bytes[i], 8);
}

bool BitString::bit(uint64_t index) const { return (bytes_[index >> 3] >> (7 - (index & 7))) & 1; }

void BitString::set_bit(uint64_t index, bool value) {
  uint8_t mask = uint8_t(0x80u >> (index & 7));
  if (value) {
    bytes_[index >> 3] |= mask;
  } else {
    bytes_[index >> 3] &= uint8_t(~mask);
  }
}

uint64_t BitString::bits(uint64_t index, unsigned count) const {
  if (count == 0) return 0;
  const uint64_t first = index >> 3;
  const uint64_t last = (index + count - 1) >> 3;
  unsigned __int128 value = 0;
  for (uint64_t i = first; i <= last; ++i) value = (value << 8) | bytes_[i];
  value >>= unsigned((last - first + 1) * 8 - (index & 7) - count);
  return count == 64 ? uint64_t(value) : uint64_t(value) & ((uint64_t(1) << count) - 1);
}

// a byte at a time, value bit count - 1 first
void BitString::overwrite(uint64_t index, uint64_t value, unsigned count) {
  const uint64_t end = index + count;
  while (index < end) {
    const unsigned within = unsigned(index & 7);
    const unsigned take = unsigned(std::min<uint64_t>(8 - within, end - index));
    const unsigned below = unsigned(end - index - take);
    const unsigned shift = 8 - within - take;
    const uint8_t mask = uint8_t(((1u << take) - 1) << shift);
    const uint8_t chunk = uint8_t(((value >> below) << shift) & mask);
    bytes_[index >> 3] = uint8_t((bytes_[index >> 3] & ~mask) | chunk);
    index += take;
  }
}

}  // namespace hbl_model
