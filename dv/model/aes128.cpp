#include "aes128.h"

#include <stdexcept>

namespace hbl_model {
namespace aes {

namespace {

// GF(2^8) with x^8 + x^4 + x^3 + x + 1
uint8_t xtime(uint8_t value) { return uint8_t(value << 1) ^ (value & 0x80 ? 0x1B : 0); }

uint8_t multiply(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  for (; b; b >>= 1, a = xtime(a)) {
    if (b & 1) product ^= a;
  }
  return product;
}

// a^254, which is the inverse for every a but 0, and 0 for 0
uint8_t inverse(uint8_t a) {
  uint8_t result = 1;
  uint8_t power = a;
  for (unsigned exponent = 254; exponent; exponent >>= 1, power = multiply(power, power)) {
    if (exponent & 1) result = multiply(result, power);
  }
  return result;
}

uint8_t rotate_left(uint8_t value, unsigned count) { return uint8_t(value << count | value >> (8 - count)); }

struct SboxTable {
  std::array<uint8_t, 256> table{};
  SboxTable() {
    for (unsigned x = 0; x < 256; ++x) {
      const uint8_t b = inverse(uint8_t(x));
      table[x] = b ^ rotate_left(b, 1) ^ rotate_left(b, 2) ^ rotate_left(b, 3) ^ rotate_left(b, 4) ^ 0x63;
    }
  }
};

const SboxTable& sbox_table() {
  static const SboxTable table;
  return table;
}

// the state is kept as the block, byte 4c + r in row r of column c

void sub_bytes(Block& state) {
  for (uint8_t& byte : state) byte = sbox(byte);
}

void shift_rows(Block& state) {
  const Block before = state;
  for (unsigned r = 1; r < 4; ++r) {
    for (unsigned c = 0; c < 4; ++c) state[4 * c + r] = before[4 * ((c + r) % 4) + r];
  }
}

void mix_columns(Block& state) {
  for (unsigned c = 0; c < 4; ++c) {
    uint8_t* column = &state[4 * c];
    const uint8_t a0 = column[0], a1 = column[1], a2 = column[2], a3 = column[3];
    column[0] = xtime(a0) ^ (xtime(a1) ^ a1) ^ a2 ^ a3;
    column[1] = a0 ^ xtime(a1) ^ (xtime(a2) ^ a2) ^ a3;
    column[2] = a0 ^ a1 ^ xtime(a2) ^ (xtime(a3) ^ a3);
    column[3] = (xtime(a0) ^ a0) ^ a1 ^ a2 ^ xtime(a3);
  }
}

void add_round_key(Block& state, const Block& round_key) {
  for (unsigned i = 0; i < kBlockBytes; ++i) state[i] ^= round_key[i];
}

int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

}  // namespace

uint8_t sbox(uint8_t value) { return sbox_table().table[value]; }

RoundKeys expand_key(const Key& key) {
  // words w[0..43], four to a round key
  std::array<std::array<uint8_t, 4>, 4 * (kRounds + 1)> words{};
  for (unsigned i = 0; i < 4; ++i) {
    for (unsigned b = 0; b < 4; ++b) words[i][b] = key[4 * i + b];
  }
  uint8_t rcon = 1;
  for (unsigned i = 4; i < words.size(); ++i) {
    std::array<uint8_t, 4> temp = words[i - 1];
    if (i % 4 == 0) {
      temp = {uint8_t(sbox(temp[1]) ^ rcon), sbox(temp[2]), sbox(temp[3]), sbox(temp[0])};
      rcon = xtime(rcon);
    }
    for (unsigned b = 0; b < 4; ++b) words[i][b] = words[i - 4][b] ^ temp[b];
  }
  RoundKeys round_keys{};
  for (unsigned round = 0; round <= kRounds; ++round) {
    for (unsigned i = 0; i < 4; ++i) {
      for (unsigned b = 0; b < 4; ++b) round_keys[round][4 * i + b] = words[4 * round + i][b];
    }
  }
  return round_keys;
}

Block encrypt(const Block& input, const RoundKeys& round_keys) {
  Block state = input;
  add_round_key(state, round_keys[0]);
  for (unsigned round = 1; round < kRounds; ++round) {
    sub_bytes(state);
    shift_rows(state);
    mix_columns(state);
    add_round_key(state, round_keys[round]);
  }
  sub_bytes(state);
  shift_rows(state);
  add_round_key(state, round_keys[kRounds]);
  return state;
}

Block encrypt(const Block& input, const Key& key) { return encrypt(input, expand_key(key)); }

// 128-bit values

Block block_of(uint64_t high, uint64_t low) {
  Block block{};
  for (unsigned i = 0; i < 8; ++i) {
    block[i] = uint8_t(high >> (56 - 8 * i));
    block[8 + i] = uint8_t(low >> (56 - 8 * i));
  }
  return block;
}

uint64_t high_of(const Block& block) {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; ++i) value = value << 8 | block[i];
  return value;
}

uint64_t low_of(const Block& block) {
  uint64_t value = 0;
  for (unsigned i = 8; i < 16; ++i) value = value << 8 | block[i];
  return value;
}

Block add(const Block& block, uint64_t addend) {
  const uint64_t low = low_of(block) + addend;
  const uint64_t high = high_of(block) + (low < addend ? 1 : 0);
  return block_of(high, low);
}

std::string to_hex(const uint8_t* bytes, size_t count) {
  if (count == 0) return "-";
  static const char digits[] = "0123456789abcdef";
  std::string text;
  text.reserve(2 * count);
  for (size_t i = 0; i < count; ++i) {
    text += digits[bytes[i] >> 4];
    text += digits[bytes[i] & 15];
  }
  return text;
}

std::string to_hex(const Block& block) { return to_hex(block.data(), block.size()); }

Block block_from_hex(const std::string& text) {
  if (text.size() != 2 * kBlockBytes) throw std::invalid_argument("aes: not 32 hex digits: " + text);
  Block block{};
  for (unsigned i = 0; i < kBlockBytes; ++i) {
    const int high = hex_digit(text[2 * i]);
    const int low = hex_digit(text[2 * i + 1]);
    if (high < 0 || low < 0) throw std::invalid_argument("aes: not 32 hex digits: " + text);
    block[i] = uint8_t(high << 4 | low);
  }
  return block;
}

// counter mode

Block initial_counter(uint64_t sfc, uint32_t hdr_word) {
  const uint64_t sfc_part = sfc & ((uint64_t(1) << kCtrSfcBits) - 1);
  const uint64_t ifc = (hdr_word >> 2) & ((1u << kIfcBits) - 1);
  const uint64_t half = sfc_part << kIfcBits | ifc;
  return block_of(half, half);
}

Block keystream_block(const RoundKeys& round_keys, const Block& initial, uint64_t j) {
  return encrypt(add(initial, j), round_keys);
}

void ctr_apply(const Key& key, const Block& initial, uint8_t* bytes, size_t count, size_t first) {
  if (count == 0) return;
  const RoundKeys round_keys = expand_key(key);
  uint64_t block_index = first / kBlockBytes;
  Block stream = keystream_block(round_keys, initial, block_index);
  for (size_t p = first; p < first + count; ++p) {
    if (p / kBlockBytes != block_index) {
      block_index = p / kBlockBytes;
      stream = keystream_block(round_keys, initial, block_index);
    }
    bytes[p - first] ^= stream[p % kBlockBytes];
  }
}

std::vector<uint8_t> xgem_crypt(const Key& key, uint64_t sfc, uint32_t hdr_word, const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> out = payload;
  ctr_apply(key, initial_counter(sfc, hdr_word), out.data(), out.size());
  return out;
}

}  // namespace aes
}  // namespace hbl_model
