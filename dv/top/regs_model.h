#ifndef HBL_DV_TOP_REGS_MODEL_H
#define HBL_DV_TOP_REGS_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "common.h"
#include "harness.h"

namespace regs {

// ID: block 0x4842, release 1.2.1
constexpr uint32_t kIdValue = 0x48420121u;

// offsets
constexpr uint32_t kId = HBL_ID_OFFSET;
constexpr uint32_t kBuild = HBL_BUILD_OFFSET;
constexpr uint32_t kCdcStatus = HBL_CDC_STATUS_OFFSET;
constexpr uint32_t kSyncCtrl = HBL_SYNC_CTRL_OFFSET;
constexpr uint32_t kLosCtrl = HBL_LOS_CTRL_OFFSET;
constexpr uint32_t kSyncStatus = HBL_SYNC_STATUS_OFFSET;
constexpr uint32_t kSfcLo = HBL_SFC_LO_OFFSET;
constexpr uint32_t kSfcHi = HBL_SFC_HI_OFFSET;
constexpr uint32_t kPonidLo = HBL_PONID_LO_OFFSET;
constexpr uint32_t kPonidHi = HBL_PONID_HI_OFFSET;
constexpr uint32_t kIrqStatus = HBL_IRQ_STATUS_OFFSET;
constexpr uint32_t kIrqEnable = HBL_IRQ_ENABLE_OFFSET;
constexpr uint32_t kBerInterval = HBL_BER_INTERVAL_OFFSET;
constexpr uint32_t kSfSet = HBL_SF_SET_OFFSET;
constexpr uint32_t kSfClear = HBL_SF_CLEAR_OFFSET;
constexpr uint32_t kSdSet = HBL_SD_SET_OFFSET;
constexpr uint32_t kSdClear = HBL_SD_CLEAR_OFFSET;
constexpr uint32_t kStatsStatus = HBL_STATS_STATUS_OFFSET;
constexpr uint32_t kSnapshot = HBL_SNAPSHOT_OFFSET;
constexpr uint32_t kCountersFirst = HBL_CORRECTED_SYMBOLS_OFFSET;
constexpr uint32_t kCountersLast = HBL_US_LENGTH_MISMATCH_OFFSET;
constexpr uint32_t kCorrectedSymbols = HBL_CORRECTED_SYMBOLS_OFFSET;
constexpr uint32_t kCorrectedBits = HBL_CORRECTED_BITS_OFFSET;
constexpr uint32_t kUncorrectableCws = HBL_UNCORRECTABLE_CWS_OFFSET;
constexpr uint32_t kFramesDelivered = HBL_FRAMES_DELIVERED_OFFSET;
constexpr uint32_t kFramesDiscarded = HBL_FRAMES_DISCARDED_OFFSET;
constexpr uint32_t kFramesTruncated = HBL_FRAMES_TRUNCATED_OFFSET;
constexpr uint32_t kPsyncMissed = HBL_PSYNC_MISSED_OFFSET;
constexpr uint32_t kSfcHecFails = HBL_SFC_HEC_FAILS_OFFSET;
constexpr uint32_t kPonidHecFails = HBL_PONID_HEC_FAILS_OFFSET;
constexpr uint32_t kSfcJumps = HBL_SFC_JUMPS_OFFSET;
constexpr uint32_t kBerLast = HBL_BER_LAST_OFFSET;
constexpr uint32_t kUsSent = HBL_US_SENT_OFFSET;
constexpr uint32_t kUsUnderrun = HBL_US_UNDERRUN_OFFSET;
constexpr uint32_t kUsAbandoned = HBL_US_ABANDONED_OFFSET;
constexpr uint32_t kUsLate = HBL_US_LATE_OFFSET;
constexpr uint32_t kUsOverlap = HBL_US_OVERLAP_OFFSET;
constexpr uint32_t kUsBadFrame = HBL_US_BAD_FRAME_OFFSET;
constexpr uint32_t kUsBadProfile = HBL_US_BAD_PROFILE_OFFSET;
constexpr uint32_t kUsFlushed = HBL_US_FLUSHED_OFFSET;
constexpr uint32_t kUsLengthMismatch = HBL_US_LENGTH_MISMATCH_OFFSET;
constexpr uint32_t kUsCtrl = HBL_US_CTRL_OFFSET;
constexpr uint32_t kEqDelay = HBL_EQ_DELAY_OFFSET;
constexpr uint32_t kResponseTime = HBL_RESPONSE_TIME_OFFSET;
constexpr uint32_t kLaserCtrl = HBL_LASER_CTRL_OFFSET;
constexpr uint32_t kIssueLead = HBL_ISSUE_LEAD_OFFSET;
constexpr uint32_t kProfileCount = HBL_PROFILE_COUNT_OFFSET;
constexpr uint32_t kUsStatus = HBL_US_STATUS_OFFSET;
constexpr uint32_t kProfileBank = HBL_PROFILE_BANK_OFFSET;
constexpr uint32_t kTodCtrl = HBL_TOD_CTRL_OFFSET;
constexpr uint32_t kTodSecLo = HBL_TOD_SEC_LO_OFFSET;
constexpr uint32_t kTodSecHi = HBL_TOD_SEC_HI_OFFSET;
constexpr uint32_t kTodNs = HBL_TOD_NS_OFFSET;
constexpr uint32_t kTodIncrLo = HBL_TOD_INCR_LO_OFFSET;
constexpr uint32_t kTodIncrHi = HBL_TOD_INCR_HI_OFFSET;
constexpr uint32_t kTodSetSecLo = HBL_TOD_SET_SEC_LO_OFFSET;
constexpr uint32_t kTodSetSecHi = HBL_TOD_SET_SEC_HI_OFFSET;
constexpr uint32_t kTodSetNs = HBL_TOD_SET_NS_OFFSET;
constexpr uint32_t kTodStep = HBL_TOD_STEP_OFFSET;
constexpr uint32_t kTodCapSfcLo = HBL_TOD_CAP_SFC_LO_OFFSET;
constexpr uint32_t kTodCapSfcHi = HBL_TOD_CAP_SFC_HI_OFFSET;
constexpr uint32_t kTodCapStatus = HBL_TOD_CAP_STATUS_OFFSET;
constexpr uint32_t kTodCapSecLo = HBL_TOD_CAP_SEC_LO_OFFSET;
constexpr uint32_t kTodCapSecHi = HBL_TOD_CAP_SEC_HI_OFFSET;
constexpr uint32_t kTodCapNs = HBL_TOD_CAP_NS_OFFSET;
constexpr uint32_t kTodCapFrac = HBL_TOD_CAP_FRAC_OFFSET;

// profile registers, shadow bank
constexpr uint32_t kProfileBase = HBL_PROFILE_BASE_OFFSET;
constexpr uint32_t kProfileStride = HBL_PROFILE_STRIDE;
constexpr uint32_t kPreambleHi = HBL_PROFILE_PREAMBLE_HI;
constexpr uint32_t kPreambleLo = HBL_PROFILE_PREAMBLE_LO;
constexpr uint32_t kRepeats = HBL_PROFILE_REPEATS;
constexpr uint32_t kDelimiterHi = HBL_PROFILE_DELIMITER_HI;
constexpr uint32_t kDelimiterLo = HBL_PROFILE_DELIMITER_LO;
constexpr unsigned kProfileFields = 5;
constexpr uint32_t profile_address(unsigned profile, unsigned field) {
  return kProfileBase + kProfileStride * profile + 4 * field;
}

// limits of the build the harness is made for (Harness::max_grants() and
// the others give the same values)
constexpr uint32_t kMaxEqdFrames = HBL_MAX_EQD_FRAMES;
constexpr uint32_t kProfiles = HBL_PROFILES;
constexpr uint32_t kMaxPsyncDist = HBL_MAX_PSYNC_DIST;
constexpr uint32_t kMaxGrants = HBL_MAX_GRANTS;
constexpr uint32_t kLineBitsPerFrame = HBL_LINE_BITS_PER_FRAME;
constexpr uint32_t kEqDelayMax = kMaxEqdFrames * kLineBitsPerFrame;
constexpr uint32_t kIssueLeadMin = HBL_ISSUE_LEAD_MIN;
constexpr uint32_t kTodNsMax = HBL_TOD_NS_MAX;
constexpr uint32_t kTodStepMax = HBL_TOD_STEP_MAX;
constexpr uint64_t kTodIncrW32 = HBL_TOD_INCR_W32_RESET;
constexpr uint64_t kTodIncrW64 = HBL_TOD_INCR_W64_RESET;

// CDC_STATUS fields
constexpr uint32_t kCdcLineReset = HBL_CDC_STATUS_LINE_RESET_MASK;
constexpr uint32_t kCdcTimeout = HBL_CDC_STATUS_TIMEOUT_MASK;
constexpr uint32_t kCdcPending = HBL_CDC_STATUS_PENDING_MASK;
constexpr uint32_t kCdcLineStopped = HBL_CDC_STATUS_LINE_STOPPED_MASK;
constexpr uint32_t kCdcStopped = HBL_CDC_STATUS_STOPPED_MASK;

// SYNC_STATUS fields
constexpr uint32_t kSyncStateMask = HBL_SYNC_STATUS_STATE_MASK;
constexpr uint32_t kSyncLos = HBL_SYNC_STATUS_LOS_MASK;
constexpr uint32_t kSyncOffsetShift = HBL_SYNC_STATUS_BIT_OFFSET_SHIFT;
constexpr uint32_t kSyncOffsetMask = HBL_SYNC_STATUS_BIT_OFFSET_MASK;

// PROFILE_BANK fields
constexpr uint32_t kBankActive = HBL_PROFILE_BANK_ACTIVE_MASK;
constexpr uint32_t kBankPending = HBL_PROFILE_BANK_PENDING_MASK;
constexpr uint32_t kBankCommit = HBL_PROFILE_BANK_COMMIT_MASK;

// TOD_CTRL commands and TOD_CAP_STATUS fields
constexpr uint32_t kTodSet = HBL_TOD_CTRL_SET_MASK;
constexpr uint32_t kTodStepCommand = HBL_TOD_CTRL_STEP_MASK;
constexpr uint32_t kTodRate = HBL_TOD_CTRL_RATE_MASK;
constexpr uint32_t kTodArm = HBL_TOD_CTRL_ARM_MASK;
constexpr uint32_t kTodDisarm = HBL_TOD_CTRL_DISARM_MASK;
constexpr uint32_t kCapArmed = HBL_TOD_CAP_STATUS_ARMED_MASK;
constexpr uint32_t kCapDone = HBL_TOD_CAP_STATUS_DONE_MASK;
constexpr uint32_t kCapMissed = HBL_TOD_CAP_STATUS_MISSED_MASK;

// events
constexpr uint32_t kEvSyncGained = HBL_IRQ_SYNC_GAINED;
constexpr uint32_t kEvFrameLost = HBL_IRQ_FRAME_LOST;
constexpr uint32_t kEvSignalLost = HBL_IRQ_SIGNAL_LOST;
constexpr uint32_t kEvPsyncMissed = HBL_IRQ_PSYNC_MISSED;
constexpr uint32_t kEvSfcHecFail = HBL_IRQ_SFC_HEC_FAIL;
constexpr uint32_t kEvSfcJump = HBL_IRQ_SFC_JUMP;
constexpr uint32_t kEvPonidHecFail = HBL_IRQ_PONID_HEC_FAIL;
constexpr uint32_t kEvPonidChange = HBL_IRQ_PONID_CHANGE;
constexpr uint32_t kEvFrameTruncated = HBL_IRQ_FRAME_TRUNCATED;
constexpr uint32_t kEvUncorrectable = HBL_IRQ_UNCORRECTABLE;
constexpr uint32_t kEvSfSet = HBL_IRQ_SF_SET;
constexpr uint32_t kEvSfClear = HBL_IRQ_SF_CLEAR;
constexpr uint32_t kEvSdSet = HBL_IRQ_SD_SET;
constexpr uint32_t kEvSdClear = HBL_IRQ_SD_CLEAR;
constexpr uint32_t kEvIntervalDone = HBL_IRQ_INTERVAL_DONE;
constexpr uint32_t kEvUsReject = HBL_IRQ_US_REJECT;
constexpr uint32_t kEvUsUnderrun = HBL_IRQ_US_UNDERRUN;
constexpr uint32_t kEvUsLengthMismatch = HBL_IRQ_US_LENGTH_MISMATCH;
constexpr uint32_t kEvTodCapture = HBL_IRQ_TOD_CAPTURE;
constexpr uint32_t kEvAll = HBL_IRQ_ALL;

// kReadWrite reads back what was stored; kCommand is RW but a write acts
// (PROFILE_BANK.commit) instead of storing
enum class Access { kReadOnly, kReadWrite, kWriteOnly, kReadW1c, kCommand };
enum class Domain { kApb, kLine };

// How far the model predicts a read.
//  kExact      from the writes and resets alone
//  kQuietLine  only while no frame is ever found and no grant is sent, which
//              every register test keeps to; the value then follows from the
//              writes and resets too
//  kUnused     the value moves on its own (the time of day), so only the
//              unused bits are compared
enum class Prediction { kExact, kQuietLine, kUnused };

struct RegInfo {
  uint32_t offset;
  std::string name;
  Access access;
  Domain domain;
  uint32_t reset;
  uint32_t write_mask;  // bits a write stores (RW) or clears (W1C)
  Prediction prediction;
};

const std::vector<RegInfo>& register_map();
const RegInfo* find_register(uint32_t address);
std::string register_name(uint32_t address);
uint32_t build_value(int width, bool xgspon);
uint64_t tod_incr_reset(int width);
bool is_profile_register(uint32_t offset);

// Expected read of one register. Bits outside `compare` are not checked.
struct Expect {
  bool error = false;
  uint32_t value = 0;
  uint32_t compare = 0xFFFFFFFF;
};

// Register state as software sees it on a quiet line: no frame is ever found
// and no grant is sent. Status that follows traffic takes its quiet-line value.
class RegsModel {
 public:
  RegsModel(int width, bool xgspon);

  // rx_sd low keeps loss of signal asserted. SIGNAL_LOST may or may not be
  // raised for a loss that is present from the reset on, so it is not
  // compared in that case.
  void set_signal_present(bool present);
  // SYNC_STATUS.los and SIGNAL_LOST are not compared while a test cannot
  // place a loss of signal in time (around a line clock stop)
  void set_loss_unknown(bool unknown) { loss_unknown_ = unknown; }
  // SIGNAL_LOST has been raised and not cleared since
  void set_signal_lost_raised() { signal_lost_raised_ = true; }

  void reset_line();
  void reset_apb();
  void set_line_in_reset(bool in_reset) { line_in_reset_ = in_reset; }
  void set_timeout(bool timeout) { timeout_ = timeout; }
  void set_pending(bool pending) { pending_ = pending; }
  void set_line_stopped(bool stopped) { line_stopped_ = stopped; }
  void set_stopped(bool stopped) { stopped_ = stopped; }
  // CDC_STATUS bits that a test cannot place in time and leaves uncompared
  void set_cdc_unknown(uint32_t bits) { cdc_unknown_ = bits; }
  bool line_in_reset() const { return line_in_reset_; }
  bool timeout() const { return timeout_; }
  bool pending() const { return pending_; }
  bool stopped() const { return stopped_; }

  bool predict_write_error(uint32_t address, uint8_t strobe) const;
  bool predict_read_error(uint32_t address) const;
  // a write that completed without PSLVERR
  void apply_write(uint32_t address, uint32_t data);
  Expect expect_read(uint32_t address) const;

  // value held by a storage register (kReadWrite), the shadow bank for a
  // profile register
  uint32_t stored(uint32_t address) const;
  void set_stored(uint32_t address, uint32_t value);
  // the value a write of `data` stores, clamps included
  static uint32_t write_value(uint32_t offset, uint32_t data);

  unsigned active_bank() const { return active_bank_; }
  uint32_t bank_value(unsigned bank, uint32_t offset) const;

 private:
  int width_;
  bool xgspon_;
  bool signal_present_ = false;
  bool loss_unknown_ = false;
  bool signal_lost_raised_ = false;
  bool line_in_reset_ = false;
  bool timeout_ = false;
  bool pending_ = false;
  bool line_stopped_ = false;
  bool stopped_ = false;
  uint32_t cdc_unknown_ = 0;
  std::map<uint32_t, uint32_t> stored_;
  std::array<std::map<uint32_t, uint32_t>, 2> banks_;
  unsigned active_bank_ = 0;
  bool armed_ = false;
  bool armed_known_ = true;
};

// APB accesses checked against a RegsModel
class RegsChecker {
 public:
  RegsChecker(Harness& harness, RegsModel& model) : h_(harness), m_(model) {}
  // read and compare; returns the value read
  uint32_t read(uint32_t address, const std::string& where);
  // write and compare the PSLVERR outcome; the model follows a write that
  // completed without error
  bool write(uint32_t address, uint32_t data, uint8_t strobe, const std::string& where);
  void read_all(const std::string& where);
  void write_all_random(const std::string& where);
  // APB-domain registers complete with no wait state
  void check_wait_states(uint32_t address);

 private:
  Harness& h_;
  RegsModel& m_;
};


}  // namespace regs

#endif
