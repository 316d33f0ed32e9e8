#include <algorithm>
#include <cstring>
#include <sstream>

#include "hbl_model.h"

namespace hbl_model {

namespace {

constexpr unsigned kMaxCandidates = 4;
constexpr unsigned kMaxPsyncDist = 4;

// bits that differ from the PSync, counted in parallel; the builtin is a
// library call on the baseline x86-64 target
unsigned psync_distance(uint64_t window) {
  uint64_t x = window ^ kPsync;
  x -= (x >> 1) & 0x5555555555555555ull;
  x = (x & 0x3333333333333333ull) + ((x >> 2) & 0x3333333333333333ull);
  x = (x + (x >> 4)) & 0x0F0F0F0F0F0F0F0Full;
  return unsigned((x * 0x0101010101010101ull) >> 56);
}

uint64_t load64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 8; ++i) value = (value << 8) | bytes[i];
  return value;
}

}  // namespace

const char* event_name(unsigned event) {
  static const char* const names[kEventCount] = {
      "SYNC_GAINED",  "FRAME_LOST",   "SIGNAL_LOST",    "PSYNC_MISSED", "SFC_HEC_FAIL",
      "SFC_JUMP",     "PONID_HEC_FAIL", "PONID_CHANGE", "FRAME_TRUNCATED", "UNCORRECTABLE",
      "SF_SET",       "SF_CLEAR",     "SD_SET",         "SD_CLEAR",     "INTERVAL_DONE"};
  return event < kEventCount ? names[event] : "?";
}

uint32_t SyncConfig::to_register() const {
  return uint32_t(compat) | (uint32_t(psync_dist & 7) << 4) | (uint32_t(confirm_count & 7) << 8) |
         (uint32_t(loss_count & 15) << 12);
}

std::array<uint32_t, 11> Counters::as_array() const {
  return {corrected_symbols, corrected_bits, uncorrectable_cws, frames_delivered, frames_discarded, frames_truncated,
          psync_missed,      sfc_hec_fails,  ponid_hec_fails,   sfc_jumps,        ber_last};
}

PredictedBeat beat_of(const PredictedCodeword& codeword, unsigned word, int width) {
  unsigned bytes = unsigned(width / 8);
  unsigned words = kRsK / bytes;
  PredictedBeat beat{};
  for (unsigned i = 0; i < bytes; ++i) beat.data = (beat.data << 8) | codeword.delivered[word * bytes + i];
  bool final_word = word + 1 == words;
  beat.last = final_word && codeword.last;
  beat.truncated = final_word && codeword.truncated;
  beat.sof = word == 0 && codeword.cw_index == 0;
  beat.sfc = beat.sof ? codeword.sfc : 0;
  beat.cw_index = codeword.cw_index;
  beat.corrected = codeword.rs.uncorrectable ? 0 : codeword.rs.corrected;
  beat.uncorrectable = codeword.rs.uncorrectable;
  return beat;
}

Predictor::Predictor(int width) : width_(width), width_shift_(unsigned(__builtin_ctz(unsigned(width)))) {
  frame_.bytes.resize(kFrameBytes);
}

void Predictor::set_oracle(const std::vector<int64_t>& psync_line_bits) {
  oracle_ = psync_line_bits;
  std::sort(oracle_.begin(), oracle_.end());
}

void Predictor::raise(unsigned event) { events_.push_back({cycle_, event}); }

uint32_t Predictor::event_mask() const {
  uint32_t mask = 0;
  for (const auto& event : events_) mask |= 1u << event.second;
  return mask;
}

unsigned Predictor::state() const {
  switch (state_) {
    case State::kSync:
      return 2;
    case State::kPresync:
      return 1;
    default:
      return 0;
  }
}

int64_t Predictor::line_bit_of(uint64_t rx_bit) const {
  uint64_t word = rx_bit >> width_shift_;
  uint64_t first = words_ + 1 - history_count_;
  if (word < first || word > words_) return kNoLine;
  int64_t base = history_[word % kHistoryWords].line_bit;
  if (base == kNoLine) return kNoLine;
  return base + int64_t(rx_bit & (unsigned(width_) - 1));
}

bool Predictor::history_bit(uint64_t rx_bit) const {
  const RxWord& entry = history_[(rx_bit >> width_shift_) % kHistoryWords];
  return (entry.data >> (width_ - 1 - int(rx_bit & (unsigned(width_) - 1)))) & 1;
}

// one word from the SerDes

void Predictor::push(const RxWord& word) {
  cycle_ = word.cycle;

  // the synchronizer settings follow the register in hunt and are held
  // from the end of hunt
  if (state_ == State::kHunt) {
    lock_cfg_ = sync_cfg_;
    lock_cfg_.psync_dist = std::min(lock_cfg_.psync_dist, kMaxPsyncDist);
  }

  if (history_count_ > 0) ++words_;
  history_[words_ % kHistoryWords] = word;
  if (history_count_ < kHistoryWords) ++history_count_;
  uint64_t base = words_ * unsigned(width_);
  uint64_t mask = width_ == 64 ? ~uint64_t(0) : (uint64_t(1) << width_) - 1;
  uint64_t data = word.data & mask;

  // loss of signal
  bool first_bit = (data >> (width_ - 1)) & 1;
  bool uniform = data == 0 || data == mask;
  bool flat = uniform && prev_bit_ >= 0 && int(first_bit) == prev_bit_;
  prev_bit_ = int(data & 1);
  flat_run_ = flat ? flat_run_ + 1 : 0;
  if (!los_) {
    if (!word.sd || (sync_cfg_.los_run != 0 && flat_run_ >= sync_cfg_.los_run)) lose_signal();
  } else if (word.sd && !flat) {
    los_ = false;
  }
  if (los_) return;

  if (state_ == State::kSync && sync_word(base, data)) return;

  // bits, earliest first
  int i = 0;
  if (state_ != State::kSync && !candidate_due(base)) {
    // While no candidate falls due in this word, only a window within the
    // PSync distance changes the candidates, so the windows before the first
    // such are shifted in without the search.
    bool searched = false;
    for (; i < width_; ++i) {
      const uint64_t window = (window_ << 1) | ((data >> (width_ - 1 - i)) & 1);
      if (window_valid_ >= 63) {
        if (psync_distance(window) <= lock_cfg_.psync_dist) break;
        searched = true;
      }
      window_ = window;
      ++window_valid_;
    }
    if (searched) state_ = candidates_.empty() ? State::kHunt : State::kPresync;
    if (i == width_) return;
  }
  std::vector<Candidate> winners;
  for (; i < width_; ++i) {
    uint64_t rx_bit = base + unsigned(i);
    bool value = (data >> (width_ - 1 - i)) & 1;
    window_ = (window_ << 1) | uint64_t(value);
    ++window_valid_;
    if (state_ == State::kSync) {
      sync_bit(rx_bit, value);
    } else if (window_valid_ >= 64) {
      hunt_window(rx_bit, winners);
    }
  }
  if (winners.empty() || state_ == State::kSync) return;

  // sync, the smaller bit offset wins a tie within the word
  const Candidate* best = &winners[0];
  for (const Candidate& candidate : winners) {
    if (candidate.start_rx % unsigned(width_) < best->start_rx % unsigned(width_)) best = &candidate;
  }
  Candidate chosen = *best;
  state_ = State::kSync;
  missed_ = 0;
  ++segment_;
  candidates_.clear();
  prediction_valid_ = false;
  raise(kSyncGained);
  syncs_.push_back({cycle_, segment_, chosen.start_rx, line_bit_of(chosen.start_rx),
                    unsigned(chosen.start_rx % unsigned(width_))});
  begin_frame(chosen.start_rx);
  for (uint64_t rx_bit = chosen.start_rx; rx_bit < base + unsigned(width_); ++rx_bit) {
    sync_bit(rx_bit, history_bit(rx_bit));
  }
}

// whether a window ending in the word at `base` can start at or past the
// expected line bit of a candidate
bool Predictor::candidate_due(uint64_t base) const {
  if (candidates_.empty()) return false;
  if (base < 63) return true;
  int64_t first_due = INT64_MAX;
  for (const Candidate& candidate : candidates_) first_due = std::min(first_due, candidate.expected_line_bit);
  const uint64_t oldest = words_ + 1 - history_count_;
  const uint64_t first_word = std::max((base - 63) >> width_shift_, oldest);
  const uint64_t last_word = (base + unsigned(width_) - 64) >> width_shift_;
  for (uint64_t word = first_word; word <= last_word; ++word) {
    const int64_t line_bit = history_[word % kHistoryWords].line_bit;
    if (line_bit != kNoLine && line_bit + width_ - 1 >= first_due) return true;
  }
  return false;
}

void Predictor::lose_signal() {
  raise(kSignalLost);
  los_ = true;
  window_valid_ = 0;
  if (state_ == State::kSync && frame_active_) {
    if (!frame_.discard && frame_.complete_cws > 0 && frame_.complete_cws < kCodewords) end_frame(true);
  }
  frame_active_ = false;
  candidates_.clear();
  state_ = State::kHunt;
}

// hunt and pre-sync: one 64-bit window ending at end_rx

void Predictor::hunt_window(uint64_t end_rx, std::vector<Candidate>& winners) {
  unsigned distance = psync_distance(window_);
  if (candidates_.empty() && distance > lock_cfg_.psync_dist) {
    state_ = State::kHunt;
    return;
  }
  uint64_t start_rx = end_rx - 63;
  int64_t line_bit = line_bit_of(start_rx);

  // away from a PSync nothing changes before a candidate's position
  if (distance > lock_cfg_.psync_dist) {
    bool due = false;
    for (const Candidate& candidate : candidates_) {
      due = due || (line_bit != kNoLine && line_bit >= candidate.expected_line_bit);
    }
    if (!due) {
      state_ = State::kPresync;
      return;
    }
  }
  bool consumed = false;

  for (size_t i = 0; i < candidates_.size();) {
    Candidate& candidate = candidates_[i];
    if (line_bit == kNoLine || line_bit < candidate.expected_line_bit) {
      ++i;
      continue;
    }
    bool hit = line_bit == candidate.expected_line_bit && distance <= lock_cfg_.psync_dist;
    if (!hit) {
      candidates_.erase(candidates_.begin() + long(i));
      continue;
    }
    consumed = true;
    ++candidate.matches;
    candidate.expected_line_bit += int64_t(kFrameBits);
    unsigned needed = std::max(1u, lock_cfg_.confirm_count);
    if (candidate.matches >= needed) {
      Candidate won = candidate;
      won.start_rx = start_rx;
      winners.push_back(won);
    }
    ++i;
  }

  unsigned limit = lock_cfg_.compat ? 1 : kMaxCandidates;
  bool allowed = line_bit != kNoLine &&
                 (oracle_.empty() || std::binary_search(oracle_.begin(), oracle_.end(), line_bit));
  if (!consumed && distance <= lock_cfg_.psync_dist && allowed && candidates_.size() < limit) {
    candidates_.push_back({line_bit + int64_t(kFrameBits), start_rx, 0, lock_cfg_});
  }
  state_ = candidates_.empty() ? State::kHunt : State::kPresync;
}

// sync: bits of the current frame and the next PSync

// A word inside one codeword, clear of its first and last bit, only adds its
// bits to the frame, so it is taken whole.
bool Predictor::sync_word(uint64_t base, uint64_t data) {
  const uint64_t first = base - frame_.rx_start;
  const uint64_t last = first + unsigned(width_) - 1;
  if (first < kPsbdBits || last >= kFrameBits) return false;
  const uint64_t within_first = first - kPsbdBits;
  const uint64_t within_last = last - kPsbdBits;
  if (within_first % kCodewordBits == 0 || within_last % kCodewordBits == kCodewordBits - 1 ||
      within_first / kCodewordBits != within_last / kCodewordBits) {
    return false;
  }

  const unsigned shift = unsigned(first & 7);
  const unsigned __int128 aligned = static_cast<unsigned __int128>(data) << (128 - unsigned(width_) - shift);
  uint8_t* bytes = &frame_.bytes[first >> 3];
  const unsigned count = (shift + unsigned(width_) + 7) / 8;
  for (unsigned i = 0; i < count; ++i) bytes[i] |= uint8_t(aligned >> (120 - 8 * i));
  frame_.filled = last + 1;
  window_ = width_ == 64 ? data : (window_ << width_) | data;
  window_valid_ += unsigned(width_);
  return true;
}

void Predictor::begin_frame(uint64_t rx_start) {
  frame_active_ = true;
  frame_.rx_start = rx_start;
  frame_.line_bit = line_bit_of(rx_start);
  frame_.seq = frame_seq_++;
  std::fill(frame_.bytes.begin(), frame_.bytes.end(), 0);
  frame_.filled = 0;
  frame_.psbd_done = false;
  frame_.discard = false;
  frame_.sfc = 0;
  frame_.complete_cws = 0;
  frame_.cw_first_cycle.assign(kCodewords, 0);
  frame_.errors = 0;
}

void Predictor::sync_bit(uint64_t rx_bit, bool value) {
  uint64_t offset = rx_bit - frame_.rx_start;
  if (offset < kFrameBits) {
    if (value) frame_.bytes[offset >> 3] |= uint8_t(0x80u >> (offset & 7));
    frame_.filled = offset + 1;
    if (offset == kPsbdBits - 1) frame_psbd();
    if (offset >= kPsbdBits) {
      uint64_t within = offset - kPsbdBits;
      unsigned codeword = unsigned(within / kCodewordBits);
      if (within % kCodewordBits == 0) frame_.cw_first_cycle[codeword] = cycle_;
      if (within % kCodewordBits == kCodewordBits - 1) frame_codeword(codeword);
    }
    return;
  }
  if (offset != kFrameBits + 63) return;

  // the next frame's PSync has been received
  if (psync_distance(window_) <= lock_cfg_.psync_dist) {
    missed_ = 0;
  } else {
    ++missed_;
    ++counters_.psync_missed;
    raise(kPsyncMissed);
    if (missed_ >= std::max(1u, lock_cfg_.loss_count)) {
      // the counts are taken again in this word, the mode and distance stay
      // held while the rest of the word is searched
      lock_cfg_.confirm_count = sync_cfg_.confirm_count;
      lock_cfg_.loss_count = sync_cfg_.loss_count;
      raise(kFrameLost);
      frame_active_ = false;
      state_ = State::kHunt;
      candidates_.clear();
      return;
    }
  }
  begin_frame(frame_.rx_start + kFrameBits);
  for (int i = 0; i < 8; ++i) frame_.bytes[i] = uint8_t(window_ >> (56 - 8 * i));
  frame_.filled = 64;
}

void Predictor::frame_psbd() {
  frame_.psbd_done = true;
  uint64_t sfc_structure = load64(&frame_.bytes[8]) ^ kPsbdMask;
  uint64_t ponid_structure = load64(&frame_.bytes[16]) ^ kPsbdMask;

  HecResult sfc = hec_decode(sfc_structure);
  if (!sfc.valid) {
    frame_.discard = true;
    raise(kSfcHecFail);
    ++counters_.sfc_hec_fails;
    ++counters_.frames_discarded;
    if (prediction_valid_) prediction_ = (prediction_ + 1) & kFieldMask;
    interval_frame(0);
  } else {
    if (prediction_valid_ && sfc.field != prediction_) {
      raise(kSfcJump);
      ++counters_.sfc_jumps;
    }
    prediction_valid_ = true;
    prediction_ = (sfc.field + 1) & kFieldMask;
    last_sfc_ = sfc.field;
    frame_.sfc = sfc.field;
    frame_.keystream = keystream_bytes(sfc.field);
  }

  HecResult ponid = hec_decode(ponid_structure);
  if (!ponid.valid) {
    raise(kPonidHecFail);
    ++counters_.ponid_hec_fails;
  } else if (!ponid_known_ || ponid.field != ponid_) {
    ponid_ = ponid.field;
    ponid_known_ = true;
    raise(kPonidChange);
  }
}

void Predictor::frame_codeword(unsigned index) {
  frame_.complete_cws = index + 1;
  if (frame_.discard) return;

  PredictedCodeword codeword;
  codeword.frame_seq = frame_.seq;
  codeword.segment = segment_;
  codeword.frame_line_bit = frame_.line_bit;
  codeword.sfc = frame_.sfc;
  codeword.cw_index = index;
  codeword.first_cycle = frame_.cw_first_cycle[index];
  uint64_t start = kPsbdBytes + uint64_t(index) * kRsN;
  for (unsigned i = 0; i < kRsN; ++i) {
    codeword.received[i] = frame_.bytes[start + i] ^ frame_.keystream[uint64_t(index) * kRsN + i];
  }
  std::array<uint8_t, kRsN> decoded = codeword.received;
  codeword.rs = rs_decode(decoded.data());
  std::copy_n(codeword.rs.uncorrectable ? codeword.received.begin() : decoded.begin(), kRsK,
              codeword.delivered.begin());

  counters_.corrected_symbols += codeword.rs.corrected;
  counters_.corrected_bits += codeword.rs.corrected_bits;
  if (codeword.rs.uncorrectable) {
    ++counters_.uncorrectable_cws;
    raise(kUncorrectable);
    frame_.errors += 128;
  } else {
    frame_.errors += codeword.rs.corrected_bits;
  }

  if (!codewords_.empty() && index > 0 && codewords_.back().frame_seq == frame_.seq) codewords_.back().final = true;
  codeword.last = index == kCodewords - 1;
  codeword.final = codeword.last;
  if (!keep_codewords_ && !codewords_.empty()) codewords_.pop_front();
  codewords_.push_back(codeword);
  if (codeword.last) end_frame(false);
}

void Predictor::end_frame(bool truncated) {
  ++counters_.frames_delivered;
  if (truncated) {
    ++counters_.frames_truncated;
    raise(kFrameTruncated);
    PredictedCodeword& last = codewords_.back();
    last.last = true;
    last.truncated = true;
    last.final = true;
  }
  interval_frame(frame_.errors);
}

void Predictor::interval_frame(uint64_t errors) {
  if (stats_cfg_.ber_interval == 0) return;
  ++interval_frames_;
  interval_errors_ += errors;
  if (interval_frames_ < stats_cfg_.ber_interval) return;
  // the count saturates at 2^32 - 1
  uint32_t count = interval_errors_ > 0xFFFFFFFFull ? 0xFFFFFFFFu : uint32_t(interval_errors_);
  counters_.ber_last = count;
  raise(kIntervalDone);
  if (!sf_ && count >= stats_cfg_.sf_set) {
    sf_ = true;
    raise(kSfSet);
  } else if (sf_ && count <= stats_cfg_.sf_clear) {
    sf_ = false;
    raise(kSfClear);
  }
  if (!sd_ && count >= stats_cfg_.sd_set) {
    sd_ = true;
    raise(kSdSet);
  } else if (sd_ && count <= stats_cfg_.sd_clear) {
    sd_ = false;
    raise(kSdClear);
  }
  interval_frames_ = 0;
  interval_errors_ = 0;
}

void Predictor::finish() {
  for (PredictedCodeword& codeword : codewords_) codeword.final = true;
}

std::string Predictor::log_tail() const {
  std::ostringstream out;
  size_t first = events_.size() > 12 ? events_.size() - 12 : 0;
  for (size_t i = first; i < events_.size(); ++i) {
    out << " " << event_name(events_[i].second) << "@" << events_[i].first;
  }
  return out.str();
}

}  // namespace hbl_model
