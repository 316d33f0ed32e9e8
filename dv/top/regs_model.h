#ifndef HBL_DV_TOP_REGS_MODEL_H
#define HBL_DV_TOP_REGS_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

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
constexpr uint32_t kCountersLast = 0x1A8;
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

// CDC_STATUS fields
constexpr uint32_t kCdcLineReset = 1u << 0;
constexpr uint32_t kCdcTimeout = 1u << 1;
constexpr uint32_t kCdcPending = 1u << 2;

// SYNC_STATUS fields
constexpr uint32_t kSyncStateMask = 0x3;
constexpr uint32_t kSyncLos = 1u << 4;
constexpr uint32_t kSyncOffsetShift = 8;
constexpr uint32_t kSyncOffsetMask = 0x3Fu << kSyncOffsetShift;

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
constexpr uint32_t kEvAll = 0x7FFF;

enum class Access { kReadOnly, kReadWrite, kWriteOnly, kReadW1c };
enum class Domain { kApb, kLine };

struct RegInfo {
  uint32_t offset;
  const char* name;
  Access access;
  Domain domain;
  uint32_t reset;
  uint32_t write_mask;  // bits a write changes (RW) or clears (W1C)
  bool traffic;         // value follows the downstream input
};

const std::vector<RegInfo>& register_map();
const RegInfo* find_register(uint32_t address);
std::string register_name(uint32_t address);
uint32_t build_value(int width, bool xgspon);

// Expected read of one register. Bits outside `compare` are not checked.
struct Expect {
  bool error = false;
  uint32_t value = 0;
  uint32_t compare = 0xFFFFFFFF;
};

// Register state as software sees it, for a quiet line (no frame ever found).
// Status that follows traffic is given by the quiet-line settings.
class RegsModel {
 public:
  static constexpr uint32_t kMaxPsyncDist = 4;

  RegsModel(int width, bool xgspon);

  // rx_sd low keeps loss of signal asserted. SIGNAL_LOST may or may not be
  // raised for a loss that is present from the reset on, so it is not
  // compared in that case.
  void set_signal_present(bool present);

  void reset_line();
  void set_line_in_reset(bool in_reset) { line_in_reset_ = in_reset; }
  void set_timeout(bool timeout) { timeout_ = timeout; }
  void set_pending(bool pending) { pending_ = pending; }
  bool line_in_reset() const { return line_in_reset_; }
  bool timeout() const { return timeout_; }
  bool pending() const { return pending_; }

  // a completed write without PSLVERR; returns the expected PSLVERR
  bool predict_write_error(uint32_t address, uint8_t strobe) const;
  bool predict_read_error(uint32_t address) const;
  void apply_write(uint32_t address, uint32_t data);
  Expect expect_read(uint32_t address) const;

  // value held by a line-domain RW register
  uint32_t stored(uint32_t address) const;
  void set_stored(uint32_t address, uint32_t value);
  static uint32_t write_value(uint32_t offset, uint32_t data);

 private:
  int width_;
  bool xgspon_;
  bool signal_present_ = false;
  bool line_in_reset_ = false;
  bool timeout_ = false;
  bool pending_ = false;
  uint32_t sync_ctrl_ = 0;
  uint32_t los_ctrl_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t ber_interval_ = 0;
  uint32_t sf_set_ = 0;
  uint32_t sf_clear_ = 0;
  uint32_t sd_set_ = 0;
  uint32_t sd_clear_ = 0;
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

std::string hex(uint32_t value);

}  // namespace regs

#endif
