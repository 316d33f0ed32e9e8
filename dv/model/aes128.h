#ifndef HBL_DV_MODEL_AES128_H
#define HBL_DV_MODEL_AES128_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace hbl_model {
namespace aes {

// AES-128 of FIPS-197. Byte 0 of a block or key is its most significant
// byte (bits 127:120), as FIPS-197 orders input, key and output.

constexpr unsigned kBlockBytes = 16;
constexpr unsigned kKeyBytes = 16;
constexpr unsigned kRounds = 10;

using Block = std::array<uint8_t, kBlockBytes>;
using Key = std::array<uint8_t, kKeyBytes>;
using RoundKeys = std::array<Block, kRounds + 1>;

uint8_t sbox(uint8_t value);
RoundKeys expand_key(const Key& key);
Block encrypt(const Block& input, const RoundKeys& round_keys);
Block encrypt(const Block& input, const Key& key);

// 128-bit values
Block block_of(uint64_t high, uint64_t low);
uint64_t high_of(const Block& block);
uint64_t low_of(const Block& block);
Block add(const Block& block, uint64_t addend);  // modulo 2^128
std::string to_hex(const Block& block);
std::string to_hex(const uint8_t* bytes, size_t count);  // "-" when count is 0
// 32 hex digits; throws std::invalid_argument otherwise
Block block_from_hex(const std::string& text);

// XGEM counter mode

constexpr unsigned kCtrSfcBits = 50;
constexpr unsigned kIfcBits = 14;

// SFC bits 49..0 and hdr_word / 4, the 64-bit string twice
Block initial_counter(uint64_t sfc, uint32_t hdr_word);
// keystream block j is the encryption of initial + j
Block keystream_block(const RoundKeys& round_keys, const Block& initial, uint64_t j);
// XORs `count` bytes with their keystream bytes, bytes[0] being payload
// byte `first`; this encrypts and decrypts alike
void ctr_apply(const Key& key, const Block& initial, uint8_t* bytes, size_t count, size_t first = 0);
// the payload of the XGEM frame whose header is at `hdr_word` of frame `sfc`
std::vector<uint8_t> xgem_crypt(const Key& key, uint64_t sfc, uint32_t hdr_word, const std::vector<uint8_t>& payload);

}  // namespace aes
}  // namespace hbl_model

#endif
