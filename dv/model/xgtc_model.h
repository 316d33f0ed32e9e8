#ifndef HBL_DV_MODEL_XGTC_MODEL_H
#define HBL_DV_MODEL_XGTC_MODEL_H

#include <array>
#include <climits>
#include <cstdint>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "aes128.h"
#include "hbl_model.h"

namespace hbl_model {
namespace xgtc {

// frame constants

constexpr uint32_t kXgtcBytes = uint32_t(kPayloadBytes);
constexpr uint32_t kXgtcWords = kXgtcBytes / 4;
constexpr unsigned kHlendBytes = 4;
constexpr unsigned kAllocBytes = 8;
constexpr unsigned kPloamBytes = 48;
constexpr unsigned kPloamUnits = kPloamBytes / 8;
constexpr unsigned kXgemHeaderBytes = 8;
constexpr unsigned kMaxBwmapLen = 2047;
constexpr unsigned kMaxPloamCount = 255;
constexpr uint32_t kMaxPli = 16383;
constexpr uint32_t kOnuIdBroadcast = 0x3FF;
constexpr uint32_t kStartTimeChain = 0xFFFF;
constexpr uint32_t kPortIdle = 0xFFFF;
constexpr uint32_t kShortFieldBits = 19;
constexpr uint8_t kPaddingByte = 0x55;
constexpr uint32_t kSnDelayMask = 0xFFFF;

inline uint32_t padded(uint32_t bytes) { return (bytes + 3) & ~uint32_t(3); }
inline uint32_t padded(uint32_t bytes, uint32_t align) { return (bytes + align - 1) / align * align; }

// rules that differ by PON mode
inline uint32_t map_unit_words(bool xgspon) { return xgspon ? 4 : 1; }
inline uint32_t xgem_align_bytes(bool xgspon) { return xgspon ? 8 : 4; }
inline uint32_t payload_end_word(bool xgspon) { return xgspon ? kXgtcWords - 1 : kXgtcWords; }
inline uint32_t payload_end_bytes(bool xgspon) { return 4 * payload_end_word(xgspon); }
inline uint32_t max_random_delay_words(bool xgspon) { return xgspon ? 14930 : 3733; }

// HEC of the 32-bit structures (HLend, upstream header): the 64-bit code
// with its 32 leading bits zero. A correction that lands in those bits is a
// decoding failure.
uint32_t hec32_encode(uint32_t field);
HecResult hec32_decode(uint32_t structure);

// fields, most significant first, without the HEC

struct Allocation {
  uint32_t alloc_id = 0;
  bool dbru = false;
  bool ploamu = false;
  uint32_t start_time = 0;
  uint32_t grant_size = 0;
  bool fwi = false;
  unsigned profile = 0;
  uint64_t flip = 0;  // XORed onto the sent structure
};

struct XgemHeader {
  uint32_t pli = 0;
  unsigned key_index = 0;
  uint32_t port_id = 0;
  uint32_t options = 0;
  bool lf = true;
};

uint32_t hlend_field(unsigned bwmap_len, unsigned ploam_count);
uint64_t allocation_field(const Allocation& allocation);
Allocation allocation_of(uint64_t field);
uint64_t xgem_field(const XgemHeader& header);
XgemHeader xgem_header_of(uint64_t field);
uint32_t us_header_field(uint32_t onu_id, uint32_t ind);

// XGEM encryption

enum KeyType : unsigned { kKeyNone = 0, kKeyUnicast = 1, kKeyBroadcast = 2, kKeyReserved = 3 };
constexpr unsigned kKeySlots = 4;
constexpr unsigned kKeyIndexReserved = 3;
constexpr uint64_t kDecryptLatency = 12;  // line cycles the stage adds to every beat

// slots 0 and 1 hold unicast keys 1 and 2, slots 2 and 3 the broadcast ones
inline unsigned key_slot(unsigned key_type, unsigned key_index) {
  return unsigned(key_type == kKeyBroadcast) << 1 | unsigned(key_index == 2);
}

struct KeySlot {
  bool valid = false;
  aes::Key key{};
  bool operator==(const KeySlot& other) const { return valid == other.valid && key == other.key; }
};
using KeySlots = std::array<KeySlot, kKeySlots>;

// OLT side: its keys by slot and the key type of each Port-ID. A frame with
// key index 1 or 2 is sent encrypted when its port has a unicast or
// broadcast key type and the slot holds a key, and in clear otherwise.
struct OltKeys {
  KeySlots slots;
  std::map<uint32_t, unsigned> port_key_type;  // absent: kKeyNone
  void set(unsigned slot, const aes::Key& key);
  unsigned key_type(uint32_t port_id) const;
  // the key of a frame, nullptr when it is sent in clear
  const aes::Key* key_for(uint32_t port_id, unsigned key_index) const;
};

using PloamMessage = std::array<uint8_t, kPloamBytes>;
// ONU-ID in the low 10 bits of the first two bytes, the rest random
PloamMessage random_ploam(std::mt19937_64& rng, uint32_t onu_id);
uint32_t ploam_onu_id(const uint8_t* message);

// OLT side: the XGTC frame

struct XgemSpec {
  XgemSpec() { pad.fill(kPaddingByte); }
  XgemHeader header;            // header.pli is replaced by the SDU length
  std::vector<uint8_t> sdu;     // placed in full, padded to the mode's alignment
  int pli_override = -1;        // sent PLI when not negative (bad PLI tests)
  uint64_t flip = 0;            // XORed onto the sent header
  std::array<uint8_t, 7> pad;   // padding bytes, 0x55 as sent by an OLT
};

enum class Fill { kIdle, kZeros };

struct XgtcFrameSpec {
  bool xgspon = false;
  std::vector<Allocation> bwmap;
  std::vector<PloamMessage> ploams;
  uint32_t hlend_flip = 0;
  std::vector<XgemSpec> xgem;
  // after the listed frames: idle XGEM frames, then `remainder` zero bytes
  // (0 or 4, XG-PON only); or zeros to the payload end
  Fill fill = Fill::kIdle;
  uint32_t remainder = 0;
  // XGS-PON: the last word of the frame, after the payload
  uint32_t trailer = 0;
  // OLT keys: when set, the listed frames are encrypted for the frame
  // `sfc`; the keys must outlive build_frame
  const OltKeys* keys = nullptr;
  uint64_t sfc = 0;
};

struct PlacedXgem {
  uint32_t offset = 0;  // byte of the header in the XGTC frame
  XgemHeader header;    // as intended, pli = SDU length
  uint64_t flip = 0;
  int pli_override = -1;
  std::vector<uint8_t> sdu;  // plaintext
  bool filler = false;
  // OLT encryption: the slot and key used and the payload as sent
  bool encrypted = false;
  unsigned slot = 0;
  aes::Key key{};
  std::vector<uint8_t> sent;  // equal to sdu when not encrypted
};

struct XgtcFrame {
  std::vector<uint8_t> bytes;  // kXgtcBytes
  uint32_t payload_start = 0;
  std::vector<PlacedXgem> xgem;
};

uint32_t header_bytes(unsigned bwmap_len, unsigned ploam_count);
XgtcFrame build_frame(const XgtcFrameSpec& spec);
// Encrypts the listed frames of a frame built in clear, for SFC `sfc`, and
// returns how many. Filler frames and key indices 0 and 3 stay in clear.
unsigned encrypt_frame(XgtcFrame& frame, const OltKeys& keys, uint64_t sfc);

// random content

struct RandomOptions {
  bool xgspon = false;
  uint32_t onu_id = 1;
  std::vector<uint32_t> alloc_ids;  // this ONU's
  std::vector<uint32_t> port_ids;   // this ONU's enabled ports
  unsigned max_allocs = 40;
  unsigned max_ploams = 4;
  unsigned max_frames = 200;        // listed XGEM frames, idle fill after
  unsigned max_sdu = 2000;
  double header_flip_rate = 0.05;   // per structure: 1, 2 or 3 flips
  bool three_flips = true;          // headers with three flips (lose delineation)
  double minimum_run_rate = 0.1;    // a run of back-to-back 0- to 4-byte frames
  bool random_padding = false;      // padding other than 0x55, which the receiver must drop all the same
};

// bytes an XGEM frame of `pli` bytes takes in the payload
inline uint32_t xgem_size(uint32_t pli, bool xgspon) { return kXgemHeaderBytes + padded(pli, xgem_align_bytes(xgspon)); }

XgtcFrameSpec random_frame(std::mt19937_64& rng, const RandomOptions& options);

// The XGTC frame as the data of the 627 codewords of one PHY frame. The
// errors of `spec` act on the frame as line errors would. The line's random
// numbers advance as for a frame of random data.
const TxFrame& add_xgtc_frame(LineStream& line, const FrameSpec& spec, const std::vector<uint8_t>& xgtc);

// ONU side: what the PHY delivers

struct DeliveredFrame {
  uint64_t sfc = 0;
  std::vector<uint8_t> bytes;       // whole codewords, kRsK bytes each
  std::vector<uint8_t> uncorrectable;  // per delivered codeword
  bool truncated = false;
  bool errored(uint32_t first, uint32_t count) const;  // any byte from an uncorrectable codeword
};

// an error-free delivery of a built frame
DeliveredFrame clean_delivery(const std::vector<uint8_t>& xgtc, uint64_t sfc);
// takes the frames the PHY predictor has finished, front first
std::vector<DeliveredFrame> take_frames(std::deque<PredictedCodeword>& codewords);

// the same from the PHY's port, one beat at a time
class BeatCollector {
 public:
  explicit BeatCollector(int width) : width_(width) {}
  // returns true when the beat ended a frame, then frame() holds it
  bool beat(uint64_t data, bool last, const PredictedBeat& user);
  const DeliveredFrame& frame() const { return frame_; }

 private:
  int width_;
  DeliveredFrame frame_;
  bool open_ = false;
};

// ONU side: the prediction

struct PortEntry {
  bool valid = false;
  uint32_t port_id = 0;
  bool omci = false;
  unsigned key_type = kKeyNone;  // bits 18:17 of the entry
};

struct AllocEntry {
  bool valid = false;
  uint32_t alloc_id = 0;
  bool random_delay = false;
};

struct OnuConfig {
  bool xgspon = false;
  uint32_t onu_id = 0;
  bool onu_id_valid = false;
  std::vector<PortEntry> ports;
  std::vector<AllocEntry> allocs;
  unsigned fec_on = 0;        // FEC_CTRL, one bit per burst profile
  uint32_t us_frame_words = 38880;
  unsigned descriptor_fifo = 32;  // max_grants
  unsigned alloc_queue = 384;     // max_allocs x (max_eqd_frames + 2)
  // The PHY takes no descriptor and the framer pops no allocation (upstream
  // disabled), so both fill across frames. Otherwise everything of a map is
  // taken and popped before the next frame record, and a drop inside one map
  // cannot be told apart from timing, so it is reported as ambiguous.
  bool grants_held = false;
  unsigned ploam_depth = 8;
  bool keep_cut_ploam = true;   // a PLOAM message cut by truncation is kept with errored set
  bool zero_pli_beat = true;    // a PLI 0 frame of an enabled port leaves one beat with TKEEP 0
  // several valid entries of one Port-ID: OMCI when any has it, or else
  // from the entry with the lowest index
  bool omci_any_match = true;
};

// whether a valid entry holds the Port-ID, and its OMCI mark
bool port_lookup(const OnuConfig& config, uint32_t port_id, bool& omci);
// the same with the key type, the OR of the matching entries' types
bool port_lookup(const OnuConfig& config, uint32_t port_id, bool& omci, unsigned& key_type);
// T-CONT index of the lowest valid entry with the Alloc-ID, or -1
int alloc_lookup(const OnuConfig& config, uint32_t alloc_id);

// an allocation of a burst as the framer takes it from the queue
struct BurstAllocation {
  unsigned tcont = 0;
  bool dbru = false;
  bool ploamu = false;
  unsigned pair = 0;  // bank in force when the burst closed
  uint32_t grant_size = 0;
};

// grant descriptor of the bandwidth map, hbl_grant_req_t with start_ref
struct BwmapGrant {
  bool start_ref = true;
  unsigned tag = 0;
  unsigned sfc_low = 0;
  uint32_t start = 0;
  uint32_t length = 0;
  unsigned profile = 0;
  bool fec_on = false;
  uint64_t seed = 0;
  // model only: the delay of the pair in start, the bank the burst took,
  // and whether it holds a reference on it (first allocation with PLOAMu)
  uint32_t delay = 0;
  unsigned pair = 0;
  bool pair_held = false;
  // model only: the frame whose map opened the burst, the entry's random
  // delay flag, the StartTime as received and the allocation list in map
  // order
  uint64_t sfc = 0;
  bool random_delay = false;
  uint32_t start_time = 0;
  std::vector<BurstAllocation> allocations;

  static BwmapGrant unpack(const std::array<uint32_t, 4>& words);
  bool operator==(const BwmapGrant& other) const;
  std::string describe() const;
};

enum class UnitKind { kAlloc, kPloam };

struct Unit {
  UnitKind kind;
  bool first, last, errored;
  uint64_t data;
};

struct PloamRx {
  PloamMessage bytes{};
  uint32_t received_bytes = kPloamBytes;  // fewer when cut
  bool errored = false;
  bool cut = false;
  uint64_t sfc = 0;
  bool kept = false;
  bool dropped_full = false;
  // the 14 words of the receive window: message words, errored and SFC
  std::array<uint32_t, 14> window_words() const;
};

// TUSER.errored rises on the beat that holds the first byte from an
// uncorrectable codeword and stays set to the frame's last beat, which of a
// truncated frame always has it
struct XgemBeat {
  uint64_t data;
  uint32_t keep;  // bit W/8 - 1 is the first byte, bits 0 to W/8 - 1 used
  bool last;
  bool errored;
};

struct XgemRx {
  XgemHeader header;
  bool omci = false;
  unsigned key_type = kKeyNone;  // of the Port-ID lookup
  bool errored = false;
  uint64_t sfc = 0;
  uint32_t hdr_word = 0;
  std::vector<uint8_t> payload;  // PLI bytes, or those before the cut
  bool truncated = false;
  uint32_t first_errored = UINT32_MAX;  // payload byte from an uncorrectable codeword
  bool errored_by(uint32_t bytes) const { return first_errored < bytes; }
  std::vector<XgemBeat> beats(int width, bool zero_pli_beat) const;
};

enum class Loss { kNone, kHec, kErrored, kPli };

struct EventCounts {
  uint64_t frame_ok = 0, hlend_corrected = 0, hlend_fail = 0;
  uint64_t ploam_received = 0, ploam_errored = 0, ploam_dropped_full = 0;
  uint64_t frame_delivered = 0, frame_errored = 0, frame_idle = 0, frame_other_port = 0;
  uint64_t hdr_corrected = 0, loss_hec = 0, loss_errored = 0, loss_pli = 0;
  uint64_t alloc_corrected = 0, alloc_fail = 0, alloc_matched = 0, chain_orphan = 0, fwi = 0;
  uint64_t burst_dropped = 0, allocs_dropped = 0, sn_pair_used = 0;
  // decryption stage: frames leaving the port decrypted per slot, and drops
  std::array<uint64_t, kKeySlots> frame_decrypted{};
  uint64_t drop_key_reserved = 0, drop_key_invalid = 0, drop_key_type = 0;
  uint64_t key_drops() const { return drop_key_reserved + drop_key_invalid + drop_key_type; }
  EventCounts& operator+=(const EventCounts& other);
  bool operator==(const EventCounts& other) const;
  std::string describe() const;
};

struct FramePrediction {
  bool accepted = false;
  uint64_t sfc = 0;
  unsigned bwmap_len = 0, ploam_count = 0;
  uint32_t payload_start = 0;
  uint32_t received_bytes = 0;  // delivered bytes of the XGTC frame
  std::vector<Unit> units;
  std::vector<PloamRx> ploams;  // addressed to this ONU, kept or dropped
  std::vector<XgemRx> xgem;     // delivered on the XGEM stream
  Loss loss = Loss::kNone;
  uint32_t loss_word = 0;       // word of the header that lost delineation
  std::vector<BwmapGrant> grants;  // descriptors of the bursts closed by this frame, tag 0
  EventCounts events;
};

struct BwmapStats {
  uint64_t grants = 0, delayed = 0, saturated = 0, chained = 0, fec_on = 0, held = 0;
  uint64_t past_frame = 0;       // start at or past the upstream frame length
  uint64_t start_saturated = 0;  // start above 65,535, given as 65,535
  uint64_t ambiguous_drops = 0;  // drops in a map while grants are not held
};

class OnuPredictor {
 public:
  explicit OnuPredictor(const OnuConfig& config) : config_(config) {}
  OnuConfig& config() { return config_; }

  FramePrediction frame(const DeliveredFrame& delivered);
  // The same in steps, so that descriptors are predicted as the codewords
  // that close their bursts arrive: map_start from the first codewords
  // (false when the HLend drops the frame), map_take each time more of the
  // frame has arrived, then frame_rest with the whole frame. Every grant
  // goes to the back of out.grants as its burst closes.
  bool map_start(const DeliveredFrame& partial, FramePrediction& out);
  void map_take(const DeliveredFrame& delivered, FramePrediction& out, bool whole = false);
  bool map_active() const { return map_active_; }
  void frame_rest(const DeliveredFrame& delivered, FramePrediction& out);

  // the receive FIFO as software sees it
  unsigned ploam_count() const { return unsigned(fifo_.size()); }
  const PloamRx* ploam_head() const { return fifo_.empty() ? nullptr : &fifo_.front(); }
  void ploam_pop();

  const EventCounts& totals() const { return totals_; }
  const BwmapStats& bwmap_stats() const { return stats_; }

  // Serial-number pair. A commit between frames copies the message and
  // delay into the bank not in force and makes it the bank in force, unless
  // that bank is referenced, which refuses it (false).
  bool commit_pair(const PloamMessage& message, uint32_t delay);
  // a commit that the caller knows was accepted
  void load_pair(const PloamMessage& message, uint32_t delay);
  unsigned pair_bank() const { return bank_; }
  uint32_t pair_delay() const { return banks_[bank_].delay; }
  const PloamMessage& pair_message() const { return banks_[bank_].message; }
  const PloamMessage& bank_message(unsigned bank) const { return banks_[bank & 1].message; }
  unsigned references(unsigned bank) const { return references_[bank & 1]; }
  // SN_PAIR as software reads it between frames
  bool pair_busy() const;
  uint32_t sn_pair_register() const;
  // a PLOAMu of a burst that held `bank` was finished, or its list dropped
  void release_pair(unsigned bank);
  uint64_t commits() const { return commits_; }
  uint64_t commits_refused() const { return refused_; }

  // the PHY has taken every held descriptor and the framer popped or
  // dropped every list
  void release_grants();
  // what a line reset clears, the configuration included
  void line_reset();

 private:
  struct Burst {
    uint64_t sfc = 0;
    Allocation first;
    bool random_delay = false;
    unsigned allocations = 0;
    uint64_t grant_sum = 0;
    bool queue_full = false;
    std::vector<BurstAllocation> list;
  };
  bool hlend(const DeliveredFrame& delivered, FramePrediction& out);
  void structure(const Unit& unit, FramePrediction& out);
  void header(const DeliveredFrame& delivered, FramePrediction& out);
  void payload(const DeliveredFrame& delivered, FramePrediction& out);
  void close_burst(FramePrediction& out);

  OnuConfig config_;
  std::deque<PloamRx> fifo_;
  EventCounts totals_;
  BwmapStats stats_;
  bool open_ = false;
  Burst burst_;
  struct PairBank {
    PloamMessage message{};
    uint32_t delay = 0;
  };
  std::array<PairBank, 2> banks_{};
  unsigned bank_ = 0;
  std::array<unsigned, 2> references_{};
  uint64_t commits_ = 0;
  uint64_t refused_ = 0;
  unsigned fifo_count_ = 0;   // descriptors in the FIFO
  unsigned queue_count_ = 0;  // allocations in the queue, the open burst's included
  bool map_active_ = false;   // a map is being taken
  unsigned map_next_ = 0;     // its next structure
};

// Scoreboard of the descriptors that the PHY takes (grant_valid and
// grant_ready at one edge) against the predicted ones, in order. Tags count
// the descriptors taken since the line reset.
class GrantChecker {
 public:
  void expect(const FramePrediction& frame);
  void expect(const BwmapGrant& grant);
  // one line edge of the link
  void edge(bool valid, bool ready, const std::array<uint32_t, 4>& words);
  // descriptors not yet taken are lost, and the tag count restarts
  void line_reset();
  // call when the stimulus has ended; `held` descriptors may stay untaken
  void finish(size_t held = 0);
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t checked() const { return checked_; }
  uint64_t taken() const { return taken_; }
  uint64_t taken_since_reset() const { return taken_since_reset_; }
  size_t pending() const { return expected_.size(); }

 private:
  void fail(const std::string& what);
  void compare();

  std::deque<BwmapGrant> expected_;
  std::deque<BwmapGrant> seen_;
  std::vector<std::string> errors_;
  uint64_t taken_ = 0;
  uint64_t taken_since_reset_ = 0;
  uint64_t checked_ = 0;
  bool offered_ = false;
  std::array<uint32_t, 4> offer_{};
};

// counter values in register order (FRAMES_ACCEPTED at 0x300 to
// XGEM_LOSS_PLI at 0x350); SN_PAIRS_USED at 0x378 is sn_pair_used
std::array<uint64_t, 21> counter_registers(const EventCounts& counts);
// IRQ_STATUS bits that the counts raise
uint32_t irq_bits(const EventCounts& counts);
// DECRYPT counters at 0x500: frames decrypted with slots 0 to 3, then the
// drops for key index 3, slot not valid and key type
std::array<uint64_t, 7> decrypt_registers(const EventCounts& counts);
// the receiver's totals with the port's events in place of its delivered
// and errored counts, as the registers count them behind the stage
EventCounts port_totals(const EventCounts& receiver, const EventCounts& port);

// ONU side: the decryption stage

enum class KeyOutcome { kClear, kDecrypted, kDropReserved, kDropType, kDropInvalid };
const char* outcome_name(KeyOutcome outcome);

struct KeyDecision {
  KeyOutcome outcome = KeyOutcome::kClear;
  unsigned slot = 0;
  aes::Key key{};
  bool dropped() const { return outcome != KeyOutcome::kClear && outcome != KeyOutcome::kDecrypted; }
};

// the checks of a frame's first beat, in the stage's order
KeyDecision key_decision(unsigned key_index, unsigned key_type, const KeySlots& slots);
// the frame as it leaves the port: the payload decrypted for kDecrypted,
// unchanged otherwise (a truncated frame up to its last byte)
XgemRx decrypt_frame(const XgemRx& frame, const KeyDecision& decision);
// the port events of one frame
void count_outcome(const XgemRx& frame, const KeyDecision& decision, EventCounts& counts);
// A receiver prediction as the port gives it when the slots do not change:
// the frames the stage drops left out, the others decrypted, and the port's
// events in place of the receiver's delivered and errored counts.
FramePrediction at_port(const FramePrediction& receiver, const KeySlots& slots);

// The ONU's key slots over line cycles. A commit in cycle c (the register
// changes at the edge ending c) serves first beats from cycle c + 1, and a
// first beat in cycle c itself sees the previous contents. With values
// sampled after each edge, as the harness gives beats, c is the last cycle
// whose sample still shows the old slot.
class KeySlotHistory {
 public:
  KeySlotHistory() : versions_{{0, KeySlots{}}} {}
  void commit(uint64_t cycle, unsigned slot, bool valid, const aes::Key& key);
  void clear(uint64_t cycle, unsigned slot) { commit(cycle, slot, false, aes::Key{}); }
  // a line reset in cycle c clears every slot for first beats from c + 1
  void line_reset(uint64_t cycle);
  // what a first beat at the stage input in `stage_cycle` uses
  const KeySlots& at(uint64_t stage_cycle) const;
  const KeySlots& latest() const { return versions_.back().second; }
  // the contents in force at some cycle of first .. last, in order
  std::vector<const KeySlots*> during(uint64_t first, uint64_t last) const;
  size_t commits() const { return versions_.size() - 1; }

 private:
  // contents from a cycle on, in cycle order
  std::vector<std::pair<uint64_t, KeySlots>> versions_;
};

// one line of the decryption dump: SFC in hex, hdr_word in decimal, the key,
// the payload as received and as delivered ("-" when empty)
std::string decrypt_dump_line(uint64_t sfc, uint32_t hdr_word, const aes::Key& key,
                              const std::vector<uint8_t>& ciphertext, const std::vector<uint8_t>& delivered);

// Scoreboard of the XGEM stream against the predicted frames. A truncated
// frame must carry every byte that arrived, and may end on a beat with TKEEP
// 0. Bytes whose TKEEP bit is 0 must be 0.

struct XgemUser {
  uint32_t port_id = 0;
  unsigned key_index = 0;
  uint32_t options = 0;
  bool lf = false, omci = false, errored = false;
  uint64_t sfc = 0;
  uint32_t hdr_word = 0;
  bool operator==(const XgemUser& other) const;
  std::string describe() const;
};

XgemUser user_of(const XgemRx& frame);

// With the decryption stage (set_decrypt), frames are expected as the
// receiver gives them and each is decided at the port: a packet is matched
// to its frame by SFC and hdr_word, it must be delivered under the slots in
// force at its first beat's cycle minus kDecryptLatency, and every frame
// expected before it must be dropped under the slots of some cycle between
// the packets around it. Packets whose frame is not yet expected wait in the
// checker.
class XgemStreamChecker {
 public:
  XgemStreamChecker(int width, bool zero_pli_beat) : width_(width), zero_pli_beat_(zero_pli_beat) {}
  void expect(const FramePrediction& frame);
  void beat(uint64_t data, uint32_t keep, bool last, const XgemUser& user);
  // the same with the port cycle of the beat, which the stage needs
  void beat(uint64_t data, uint32_t keep, bool last, const XgemUser& user, uint64_t cycle);
  // call when the stimulus has ended and the stream is idle
  void finish();
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t frames_checked() const { return checked_; }
  size_t pending() const { return expected_.size(); }

  // the stage, with the slots the ONU holds; nullptr removes it
  void set_decrypt(const KeySlotHistory* slots) { slots_ = slots; }
  // a decrypt_dump_line for every delivered packet that was decrypted
  void set_dump(const std::string& path);
  // Stage only: every frame expected so far has left the stage input by
  // port cycle `cycle` minus kDecryptLatency, and those not delivered are
  // decided as drops. Nothing is decided while a packet waits for its frame.
  void settle(uint64_t cycle);
  // port events of the decided frames (frame_delivered, frame_errored,
  // frame_decrypted and the drops); a line reset clears them
  const EventCounts& port_counts() const { return port_; }
  void clear_counts() { port_ = EventCounts(); }
  // A line reset: the frames still expected are lost without events, as
  // are the port counts and a packet cut by the reset. Returns how many
  // frames were lost. The frames finished before the reset must have been
  // expected first, as a packet left waiting is an error.
  size_t line_reset();
  // frames decided, by outcome
  const std::map<KeyOutcome, uint64_t>& outcomes() const { return outcomes_; }

 private:
  struct Beat {
    uint64_t data;
    uint32_t keep;
    XgemUser user;
    uint64_t cycle = 0;
  };
  void fail(const std::string& what);
  void compare(const std::vector<Beat>& packet);
  void compare(const std::vector<Beat>& packet, const XgemRx& want);
  bool match(const std::vector<Beat>& packet);
  void drop_until(size_t count, uint64_t last_stage_cycle);

  int width_;
  bool zero_pli_beat_;
  std::deque<XgemRx> expected_;
  std::vector<Beat> packet_;
  std::vector<std::string> errors_;
  uint64_t checked_ = 0;
  const KeySlotHistory* slots_ = nullptr;
  std::deque<std::vector<Beat>> waiting_;
  uint64_t last_stage_cycle_ = 0;  // stage cycle of the last beat of the last packet decided
  bool any_decided_ = false;
  EventCounts port_;
  std::map<KeyOutcome, uint64_t> outcomes_;
  std::shared_ptr<std::ofstream> dump_;
};

// what the OLT meant: for a frame built from `frame` and delivered without
// line errors, the XGEM frames that reach the stream and the counts, worked
// out from the flips it sent rather than by decoding
struct Intended {
  std::vector<const PlacedXgem*> delivered;
  std::vector<KeyDecision> decisions;  // behind the stage, one per delivered frame
  EventCounts events;
};
Intended intended(const XgtcFrame& frame, const XgtcFrameSpec& spec, const OnuConfig& config);
// the same behind the stage with fixed slots: only the frames that leave the
// port, whose payload is the plaintext sdu when the OLT and ONU keys agree,
// and the port events
Intended intended(const XgtcFrame& frame, const XgtcFrameSpec& spec, const OnuConfig& config, const KeySlots& slots);

}  // namespace xgtc
}  // namespace hbl_model

#endif
