#ifndef HBL_DV_MODEL_HBL_MODEL_H
#define HBL_DV_MODEL_HBL_MODEL_H

#include <array>
#include <climits>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace hbl_model {

// frame constants

constexpr uint64_t kFrameBytes = 155520;
constexpr uint64_t kFrameBits = kFrameBytes * 8;
constexpr unsigned kPsbdBytes = 24;
constexpr unsigned kPsbdBits = kPsbdBytes * 8;
constexpr unsigned kCodewords = 627;
constexpr unsigned kRsN = 248;
constexpr unsigned kRsK = 216;
constexpr unsigned kRsParity = kRsN - kRsK;
constexpr unsigned kRsT = kRsParity / 2;
constexpr unsigned kCodewordBits = kRsN * 8;
constexpr uint64_t kPayloadBytes = uint64_t(kCodewords) * kRsK;
constexpr uint64_t kScrambledBits = uint64_t(kCodewords) * kCodewordBits;
constexpr uint64_t kPsync = 0xC5E51840FD59BB49ull;
constexpr uint64_t kPsbdMask = 0x0F0F0F0F0F0F0F0Full;
constexpr uint64_t kFieldMask = (uint64_t(1) << 51) - 1;

// GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1

uint8_t gf_mul(uint8_t a, uint8_t b);
uint8_t gf_div(uint8_t a, uint8_t b);
uint8_t gf_pow_alpha(int exponent);

// Feedback rows of an RS encoder that keeps its parity in 64-bit words and
// steps a symbol at a time: for every symbol value, its products with the
// generator coefficients 1 to parity, eight to a word with the first in the
// top byte, at rows[value * parity / 8 + word].
void rs_feedback_rows(const uint8_t* coef, unsigned parity, uint64_t* rows);

// RS(248,216), first byte is the coefficient of x^247

struct RsResult {
  bool uncorrectable = false;
  unsigned corrected = 0;       // symbols changed
  unsigned corrected_bits = 0;  // bits changed
};

void rs_encode(const uint8_t* data, uint8_t* parity);
std::array<uint8_t, kRsParity> rs_syndromes(const uint8_t* codeword);
bool rs_syndrome_zero(const uint8_t* codeword);
// Corrects codeword in place when correctable; leaves it untouched otherwise.
RsResult rs_decode(uint8_t* codeword);

// HEC of the 64-bit PSBd structures (unmasked)

uint64_t hec_encode(uint64_t field);
struct HecResult {
  bool valid = false;
  uint64_t field = 0;
  unsigned flipped = 0;
};
HecResult hec_decode(uint64_t structure);

// x^58 + x^39 + 1 keystream for one frame, one bit per byte
std::vector<uint8_t> keystream_bits(uint64_t sfc, uint64_t count);
// the same packed MSB first, one frame's worth of scrambled bytes
std::vector<uint8_t> keystream_bytes(uint64_t sfc);

// packed bit string, bit 0 is the MSB of byte 0

class BitString {
 public:
  uint64_t size() const { return size_; }
  void append(uint64_t value, unsigned count);  // count <= 64, MSB first
  void append_bytes(const uint8_t* bytes, uint64_t count);
  bool bit(uint64_t index) const;
  void set_bit(uint64_t index, bool value);
  uint64_t bits(uint64_t index, unsigned count) const;  // right aligned
  void overwrite(uint64_t index, uint64_t value, unsigned count);

 private:
  std::vector<uint8_t> bytes_;
  uint64_t size_ = 0;
};

// OLT frame generator

struct SymbolError {
  unsigned codeword;
  unsigned position;  // 0 to 247
  uint8_t value;
};

struct Decoy {
  uint64_t bit;       // from the frame start, inside the scrambled part
  uint64_t flip = 0;  // XORed onto the written PSync
};

struct FrameSpec {
  uint64_t sfc = 0;
  uint64_t ponid = 0;
  uint64_t psync_flip = 0;
  uint64_t sfc_flip = 0;
  uint64_t ponid_flip = 0;
  std::vector<SymbolError> errors;
  std::vector<Decoy> decoys;
};

struct TxFrame {
  uint64_t line_bit;  // position of the first PSync bit in the line stream
  FrameSpec spec;
  std::vector<uint8_t> payload;  // XGTC frame, 135,432 bytes
};

class LineStream {
 public:
  explicit LineStream(uint64_t seed) : rng_(seed) {}
  void add_noise(uint64_t bits);
  const TxFrame& add_frame(const FrameSpec& spec);
  // the same with a given payload (kPayloadBytes), which draws no random numbers
  const TxFrame& add_frame(const FrameSpec& spec, const std::vector<uint8_t>& payload);
  // frames with consecutive SFCs and random symbol errors
  void add_frames(unsigned count, uint64_t first_sfc, uint64_t ponid, unsigned errors_per_codeword = 0);
  const BitString& bits() const { return bits_; }
  const std::vector<TxFrame>& frames() const { return frames_; }
  const TxFrame* frame_at(uint64_t line_bit) const;
  std::mt19937_64& rng() { return rng_; }

 private:
  const TxFrame& place_frame(const FrameSpec& spec, std::vector<uint8_t> payload);

  BitString bits_;
  std::vector<TxFrame> frames_;
  std::mt19937_64 rng_;
};

// random distinct symbol errors for one codeword
std::vector<SymbolError> random_symbol_errors(std::mt19937_64& rng, unsigned codeword, unsigned count);

// SerDes: line bits into W-bit words, bit W-1 first

constexpr int64_t kNoLine = INT64_MIN;

struct RxWord {
  uint64_t cycle = 0;
  uint64_t data = 0;
  bool sd = true;
  int64_t line_bit = kNoLine;  // line position of bit W-1
};

class Serdes {
 public:
  enum class Loss { kSdLow, kFlat, kSdLowFlat };

  Serdes(const LineStream& line, int width, unsigned offset, uint64_t seed);
  int width() const { return width_; }

  // The line starts at the first word produced after start(), behind
  // `offset` random bits. Before it only random words are produced.
  void start();
  bool started() const { return started_; }
  uint64_t words_since_start() const { return words_; }
  // where a later line bit will arrive, unless slips or drops come first
  uint64_t word_of(uint64_t line_bit) const;
  unsigned offset_of(uint64_t line_bit) const;

  void set_bit_error_rate(double rate) { ber_ = rate; }
  void add_loss(uint64_t word, uint64_t count, Loss kind, bool flat_value = false);
  void add_burst(uint64_t word, unsigned bit, unsigned length);
  // drop line bits before a word, which moves the frame to a new offset
  void add_drop(uint64_t word, unsigned bits);
  void set_slip_latency(unsigned cycles) { slip_latency_ = cycles; }
  void slip_pulse(uint64_t cycle);
  uint64_t slips() const { return slips_; }
  // slips applied since the line reset, modulo W, and the line bit that the
  // next word starts with
  unsigned slip_phase() const { return phase_; }
  int64_t next_line_bit() const { return cursor_; }
  // returns to the word boundary of no slip and drops the slips not yet applied
  void line_reset();

  RxWord next(uint64_t cycle);
  bool exhausted() const;

 private:
  struct Span {
    uint64_t word, count;
    Loss kind;
    bool value;
  };
  struct Burst {
    uint64_t word;
    unsigned bit, length;
  };

  const LineStream& line_;
  int width_;
  unsigned offset_;
  std::mt19937_64 rng_;
  bool started_ = false;
  uint64_t words_ = 0;
  int64_t cursor_ = 0;  // next line bit, negative inside the offset bits
  double ber_ = 0;
  uint64_t next_error_ = UINT64_MAX;
  uint64_t bits_out_ = 0;
  std::vector<Span> losses_;
  std::vector<Burst> bursts_;
  std::vector<std::pair<uint64_t, unsigned>> drops_;
  unsigned slip_latency_ = 4;
  std::deque<uint64_t> pending_slips_;
  uint64_t slips_ = 0;
  unsigned phase_ = 0;  // slips since the line reset, modulo W
  bool flat_last_ = false;
};

// predictor

struct SyncConfig {
  bool compat = false;
  unsigned psync_dist = 2;
  unsigned confirm_count = 1;
  unsigned loss_count = 3;
  unsigned los_run = 64;
  uint32_t to_register() const;  // SYNC_CTRL value
};

struct StatsConfig {
  unsigned ber_interval = 8000;
  uint32_t sf_set = 0xFFFFFFFFu, sf_clear = 0, sd_set = 0xFFFFFFFFu, sd_clear = 0;
};

enum Event : unsigned {
  kSyncGained = 0,
  kFrameLost,
  kSignalLost,
  kPsyncMissed,
  kSfcHecFail,
  kSfcJump,
  kPonidHecFail,
  kPonidChange,
  kFrameTruncated,
  kUncorrectable,
  kSfSet,
  kSfClear,
  kSdSet,
  kSdClear,
  kIntervalDone,
  kEventCount
};
const char* event_name(unsigned event);

struct Counters {
  uint32_t corrected_symbols = 0, corrected_bits = 0, uncorrectable_cws = 0;
  uint32_t frames_delivered = 0, frames_discarded = 0, frames_truncated = 0;
  uint32_t psync_missed = 0, sfc_hec_fails = 0, ponid_hec_fails = 0, sfc_jumps = 0;
  uint32_t ber_last = 0;
  std::array<uint32_t, 11> as_array() const;  // in register order
};

struct PredictedCodeword {
  uint64_t frame_seq = 0;  // frames entered in sync since the start
  unsigned segment = 0;    // sync declarations since the start
  int64_t frame_line_bit = -1;
  uint64_t sfc = 0;
  unsigned cw_index = 0;
  uint64_t first_cycle = 0;  // cycle of the word with the codeword's first bit
  std::array<uint8_t, kRsN> received{};   // descrambled, before correction
  std::array<uint8_t, kRsK> delivered{};  // what the port must carry
  RsResult rs;
  bool last = false;
  bool truncated = false;
  bool final = false;  // no later word can change the fields above
};

struct PredictedBeat {
  uint64_t data;
  bool last;
  uint64_t sfc;
  unsigned cw_index, corrected;
  bool uncorrectable, truncated, sof;
};
PredictedBeat beat_of(const PredictedCodeword& codeword, unsigned word, int width);

struct SyncRecord {
  uint64_t cycle;
  unsigned segment;
  uint64_t rx_bit;  // received bit index of the confirming PSync
  int64_t line_bit;
  unsigned offset;  // bit offset of that PSync in its word
};

class Predictor {
 public:
  explicit Predictor(int width);

  // register values; the sync ones are taken when a candidate is created
  void set_sync_config(const SyncConfig& config) { sync_cfg_ = config; }
  void set_stats_config(const StatsConfig& config) { stats_cfg_ = config; }
  // only these line positions may start candidates (used to ask what a
  // correct block does when the decoy rule allows it to lock late)
  void set_oracle(const std::vector<int64_t>& psync_line_bits);
  // a predictor kept only for its sync points and counters stores no codewords
  void set_keep_codewords(bool keep) { keep_codewords_ = keep; }

  void push(const RxWord& word);
  // marks every codeword final; call when the stimulus ends
  void finish();

  std::deque<PredictedCodeword>& codewords() { return codewords_; }
  const std::vector<std::pair<uint64_t, unsigned>>& events() const { return events_; }
  uint32_t event_mask() const;
  void clear_events() { events_.clear(); }
  const Counters& counters() const { return counters_; }
  const std::vector<SyncRecord>& syncs() const { return syncs_; }
  unsigned state() const;  // SYNC_STATUS.state
  bool los() const { return los_; }
  uint64_t last_sfc() const { return last_sfc_; }
  uint64_t ponid() const { return ponid_; }
  bool ponid_known() const { return ponid_known_; }
  bool sf() const { return sf_; }
  bool sd() const { return sd_; }
  uint64_t frames_in_sync() const { return frame_seq_; }
  std::string log_tail() const;

 private:
  enum class State { kHunt, kPresync, kSync };
  struct Candidate {
    int64_t expected_line_bit;
    uint64_t start_rx;
    unsigned matches;
    SyncConfig config;
  };
  struct FrameState {
    uint64_t rx_start = 0;
    int64_t line_bit = -1;
    uint64_t seq = 0;
    std::vector<uint8_t> bytes;
    uint64_t filled = 0;
    bool psbd_done = false;
    bool discard = false;
    uint64_t sfc = 0;
    std::vector<uint8_t> keystream;
    unsigned complete_cws = 0;
    std::vector<uint64_t> cw_first_cycle;
    uint64_t errors = 0;  // bit-error estimate contribution
  };

  void raise(unsigned event);
  int64_t line_bit_of(uint64_t rx_bit) const;
  bool history_bit(uint64_t rx_bit) const;
  bool candidate_due(uint64_t base) const;
  void lose_signal();
  void hunt_window(uint64_t end_rx, std::vector<Candidate>& winners);
  void sync_bit(uint64_t rx_bit, bool value);
  bool sync_word(uint64_t base, uint64_t data);
  void begin_frame(uint64_t rx_start);
  void frame_psbd();
  void frame_codeword(unsigned index);
  void end_frame(bool truncated);
  void interval_frame(uint64_t errors);

  static constexpr unsigned kHistoryWords = 4;

  int width_;
  unsigned width_shift_;  // log2 of the width, which is 32 or 64
  SyncConfig sync_cfg_;
  StatsConfig stats_cfg_;
  std::vector<int64_t> oracle_;
  bool keep_codewords_ = true;

  uint64_t words_ = 0;
  uint64_t cycle_ = 0;
  // the last few words, word n at n % kHistoryWords
  std::array<RxWord, kHistoryWords> history_{};
  unsigned history_count_ = 0;

  bool los_ = false;
  uint64_t flat_run_ = 0;
  int prev_bit_ = -1;

  uint64_t window_ = 0;
  uint64_t window_valid_ = 0;

  State state_ = State::kHunt;
  std::vector<Candidate> candidates_;
  SyncConfig lock_cfg_;
  unsigned missed_ = 0;
  unsigned segment_ = 0;
  uint64_t frame_seq_ = 0;
  FrameState frame_;
  bool frame_active_ = false;

  uint64_t last_sfc_ = 0;
  bool prediction_valid_ = false;
  uint64_t prediction_ = 0;
  uint64_t ponid_ = 0;
  bool ponid_known_ = false;

  Counters counters_;
  unsigned interval_frames_ = 0;
  uint64_t interval_errors_ = 0;
  bool sf_ = false, sd_ = false;

  std::deque<PredictedCodeword> codewords_;
  std::vector<std::pair<uint64_t, unsigned>> events_;
  std::vector<SyncRecord> syncs_;
};

}  // namespace hbl_model

#endif
