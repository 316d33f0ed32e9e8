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

// offsets
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCdcStatus = 0x008;
constexpr uint32_t kSyncCtrl = 0x100;
constexpr uint32_t kLosCtrl = 0x104;
constexpr uint32_t kSyncStatus = 0x108;
constexpr uint32_t kSfcLo = 0x110;
constexpr uint32_t kSfcHi = 0x114;
constexpr uint32_t kPonidLo = 0x118;
constexpr uint32_t kPonidHi = 0x11C;
constexpr uint32_t kIrqStatus = 0x120;
constexpr uint32_t kIrqEnable = 0x124;
constexpr uint32_t kBerInterval = 0x140;
constexpr uint32_t kSfSet = 0x144;
constexpr uint32_t kSfClear = 0x148;
constexpr uint32_t kSdSet = 0x14C;
constexpr uint32_t kSdClear = 0x150;
constexpr uint32_t kStatsStatus = 0x154;
constexpr uint32_t kSnapshot = 0x158;
constexpr uint32_t kCountersFirst = 0x180;
constexpr uint32_t kCountersLast = 0x1CC;
constexpr uint32_t kCorrectedSymbols = 0x180;
constexpr uint32_t kCorrectedBits = 0x184;
constexpr uint32_t kUncorrectableCws = 0x188;
constexpr uint32_t kFramesDelivered = 0x18C;
constexpr uint32_t kFramesDiscarded = 0x190;
constexpr uint32_t kFramesTruncated = 0x194;
constexpr uint32_t kPsyncMissed = 0x198;
constexpr uint32_t kSfcHecFails = 0x19C;
constexpr uint32_t kPonidHecFails = 0x1A0;
constexpr uint32_t kSfcJumps = 0x1A4;
constexpr uint32_t kBerLast = 0x1A8;
constexpr uint32_t kUsSent = 0x1AC;
constexpr uint32_t kUsUnderrun = 0x1B0;
constexpr uint32_t kUsAbandoned = 0x1B4;
constexpr uint32_t kUsLate = 0x1B8;
constexpr uint32_t kUsOverlap = 0x1BC;
constexpr uint32_t kUsBadFrame = 0x1C0;
constexpr uint32_t kUsBadProfile = 0x1C4;
constexpr uint32_t kUsFlushed = 0x1C8;
constexpr uint32_t kUsLengthMismatch = 0x1CC;
constexpr uint32_t kUsCtrl = 0x200;
constexpr uint32_t kEqDelay = 0x204;
constexpr uint32_t kResponseTime = 0x208;
constexpr uint32_t kLaserCtrl = 0x20C;
constexpr uint32_t kIssueLead = 0x210;
constexpr uint32_t kProfileCount = 0x214;
constexpr uint32_t kUsStatus = 0x218;
constexpr uint32_t kProfileBank = 0x21C;
constexpr uint32_t kTodCtrl = 0x300;
constexpr uint32_t kTodSecLo = 0x304;
constexpr uint32_t kTodSecHi = 0x308;
constexpr uint32_t kTodNs = 0x30C;
constexpr uint32_t kTodIncrLo = 0x310;
constexpr uint32_t kTodIncrHi = 0x314;
constexpr uint32_t kTodSetSecLo = 0x318;
constexpr uint32_t kTodSetSecHi = 0x31C;
constexpr uint32_t kTodSetNs = 0x320;
constexpr uint32_t kTodStep = 0x324;
constexpr uint32_t kTodCapSfcLo = 0x328;
constexpr uint32_t kTodCapSfcHi = 0x32C;
constexpr uint32_t kTodCapStatus = 0x330;
constexpr uint32_t kTodCapSecLo = 0x334;
constexpr uint32_t kTodCapSecHi = 0x338;
constexpr uint32_t kTodCapNs = 0x33C;
constexpr uint32_t kTodCapFrac = 0x340;

// profile registers, shadow bank
constexpr uint32_t kProfileBase = 0x400;
constexpr uint32_t kProfileStride = 0x20;
constexpr uint32_t kPreambleHi = 0x00;
constexpr uint32_t kPreambleLo = 0x04;
constexpr uint32_t kRepeats = 0x08;
constexpr uint32_t kDelimiterHi = 0x0C;
constexpr uint32_t kDelimiterLo = 0x10;
constexpr unsigned kProfileFields = 5;
constexpr uint32_t profile_address(unsigned profile, unsigned field) {
  return kProfileBase + kProfileStride * profile + 4 * field;
}

// build constants, the same in the four shipped builds
constexpr uint32_t kMaxEqdFrames = 4;
constexpr uint32_t kProfiles = 4;
constexpr uint32_t kMaxPsyncDist = 4;
constexpr uint32_t kMaxGrants = 32;
constexpr uint32_t kLineBitsPerFrame = 1244160;
constexpr uint32_t kEqDelayMax = kMaxEqdFrames * kLineBitsPerFrame;
constexpr uint32_t kIssueLeadMin = 4096;
constexpr uint32_t kTodNsMax = 999'999'999;
constexpr uint32_t kTodStepMax = 999'999'000;
constexpr uint64_t kTodIncrW32 = 0x3370B96A673Eull;
constexpr uint64_t kTodIncrW64 = 0x66E172D4CE7Cull;

// CDC_STATUS fields
constexpr uint32_t kCdcLineReset = 1u << 0;
constexpr uint32_t kCdcTimeout = 1u << 1;
constexpr uint32_t kCdcPending = 1u << 2;
constexpr uint32_t kCdcLineStopped = 1u << 3;
constexpr uint32_t kCdcStopped = 1u << 4;

// SYNC_STATUS fields
constexpr uint32_t kSyncStateMask = 0x3;
constexpr uint32_t kSyncLos = 1u << 4;
constexpr uint32_t kSyncOffsetShift = 8;
constexpr uint32_t kSyncOffsetMask = 0x3Fu << kSyncOffsetShift;

// PROFILE_BANK fields
constexpr uint32_t kBankActive = 1u << 0;
constexpr uint32_t kBankPending = 1u << 1;
constexpr uint32_t kBankCommit = 1u << 8;

// TOD_CTRL commands and TOD_CAP_STATUS fields
constexpr uint32_t kTodSet = 1u << 0;
constexpr uint32_t kTodStepCommand = 1u << 1;
constexpr uint32_t kTodRate = 1u << 2;
constexpr uint32_t kTodArm = 1u << 3;
constexpr uint32_t kTodDisarm = 1u << 4;
constexpr uint32_t kCapArmed = 1u << 0;
constexpr uint32_t kCapDone = 1u << 1;
constexpr uint32_t kCapMissed = 1u << 2;

// events
constexpr uint32_t kEvSyncGained = 1u << 0;
constexpr uint32_t kEvFrameLost = 1u << 1;
constexpr uint32_t kEvSignalLost = 1u << 2;
constexpr uint32_t kEvPsyncMissed = 1u << 3;
constexpr uint32_t kEvSfcHecFail = 1u << 4;
constexpr uint32_t kEvSfcJump = 1u << 5;
constexpr uint32_t kEvPonidHecFail = 1u << 6;
constexpr uint32_t kEvPonidChange = 1u << 7;
constexpr uint32_t kEvFrameTruncated = 1u << 8;
constexpr uint32_t kEvUncorrectable = 1u << 9;
constexpr uint32_t kEvSfSet = 1u << 10;
constexpr uint32_t kEvSfClear = 1u << 11;
constexpr uint32_t kEvSdSet = 1u << 12;
constexpr uint32_t kEvSdClear = 1u << 13;
constexpr uint32_t kEvIntervalDone = 1u << 14;
constexpr uint32_t kEvUsReject = 1u << 15;
constexpr uint32_t kEvUsUnderrun = 1u << 16;
constexpr uint32_t kEvUsLengthMismatch = 1u << 17;
constexpr uint32_t kEvTodCapture = 1u << 18;
constexpr uint32_t kEvAll = 0x7FFFF;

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
