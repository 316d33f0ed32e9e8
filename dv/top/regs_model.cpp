#include "regs_model.h"

#include <algorithm>
#include <cstdio>

namespace regs {

namespace {

constexpr uint32_t kAll = 0xFFFFFFFF;
constexpr uint32_t kBuildValue = 0;  // reset taken from the build

const char* const kCounterNames[] = {
    "CORRECTED_SYMBOLS", "CORRECTED_BITS", "UNCORRECTABLE_CWS", "FRAMES_DELIVERED",
    "FRAMES_DISCARDED",  "FRAMES_TRUNCATED", "PSYNC_MISSED",    "SFC_HEC_FAILS",
    "PONID_HEC_FAILS",   "SFC_JUMPS",        "BER_LAST",        "US_SENT",
    "US_UNDERRUN",       "US_ABANDONED",     "US_LATE",         "US_OVERLAP",
    "US_BAD_FRAME",      "US_BAD_PROFILE",   "US_FLUSHED",      "US_LENGTH_MISMATCH"};

const char* const kProfileFieldNames[kProfileFields] = {"PREAMBLE_HI", "PREAMBLE_LO", "REPEATS",
                                                        "DELIMITER_HI", "DELIMITER_LO"};
const uint32_t kProfileFieldMasks[kProfileFields] = {kAll, kAll, HBL_PROFILE_REPEATS_MASK, kAll, kAll};

constexpr uint32_t kSyncCtrlFields = HBL_SYNC_CTRL_COMPAT_MASK | HBL_SYNC_CTRL_PSYNC_DIST_MASK |
                                     HBL_SYNC_CTRL_CONFIRM_COUNT_MASK | HBL_SYNC_CTRL_LOSS_COUNT_MASK;
constexpr uint32_t kLaserCtrlFields = HBL_LASER_CTRL_LEAD_MASK | HBL_LASER_CTRL_LAG_MASK;
constexpr uint32_t kTodCommands = kTodSet | kTodStepCommand | kTodRate | kTodArm | kTodDisarm;

}  // namespace

const std::vector<RegInfo>& register_map() {
  static const std::vector<RegInfo> map = [] {
    using A = Access;
    using D = Domain;
    using P = Prediction;
    std::vector<RegInfo> list = {
        {kId, "ID", A::kReadOnly, D::kApb, kIdValue, 0, P::kExact},
        {kBuild, "BUILD", A::kReadOnly, D::kApb, kBuildValue, 0, P::kExact},
        {kCdcStatus, "CDC_STATUS", A::kReadW1c, D::kApb, 0, kCdcTimeout | kCdcStopped, P::kExact},
        {kSyncCtrl, "SYNC_CTRL", A::kReadWrite, D::kLine, HBL_SYNC_CTRL_RESET, kSyncCtrlFields, P::kExact},
        {kLosCtrl, "LOS_CTRL", A::kReadWrite, D::kLine, HBL_LOS_CTRL_RESET, HBL_LOS_CTRL_LOS_RUN_MASK,
         P::kExact},
        {kSyncStatus, "SYNC_STATUS", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kSfcLo, "SFC_LO", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kSfcHi, "SFC_HI", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kPonidLo, "PONID_LO", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kPonidHi, "PONID_HI", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kIrqStatus, "IRQ_STATUS", A::kReadW1c, D::kLine, 0, kEvAll, P::kQuietLine},
        {kIrqEnable, "IRQ_ENABLE", A::kReadWrite, D::kLine, 0, kEvAll, P::kExact},
        {kBerInterval, "BER_INTERVAL", A::kReadWrite, D::kLine, HBL_BER_INTERVAL_RESET,
         HBL_BER_INTERVAL_FRAMES_MASK, P::kExact},
        {kSfSet, "SF_SET", A::kReadWrite, D::kLine, HBL_SF_SET_RESET, kAll, P::kExact},
        {kSfClear, "SF_CLEAR", A::kReadWrite, D::kLine, HBL_SF_CLEAR_RESET, kAll, P::kExact},
        {kSdSet, "SD_SET", A::kReadWrite, D::kLine, HBL_SD_SET_RESET, kAll, P::kExact},
        {kSdClear, "SD_CLEAR", A::kReadWrite, D::kLine, HBL_SD_CLEAR_RESET, kAll, P::kExact},
        {kStatsStatus, "STATS_STATUS", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kSnapshot, "SNAPSHOT", A::kWriteOnly, D::kLine, 0, HBL_SNAPSHOT_TAKE_MASK, P::kExact},
        {kUsCtrl, "US_CTRL", A::kReadWrite, D::kLine, HBL_US_CTRL_RESET, HBL_US_CTRL_ENABLE_MASK, P::kExact},
        {kEqDelay, "EQ_DELAY", A::kReadWrite, D::kLine, HBL_EQ_DELAY_RESET, HBL_EQ_DELAY_EQ_DELAY_MASK,
         P::kExact},
        {kResponseTime, "RESPONSE_TIME", A::kReadWrite, D::kLine, HBL_RESPONSE_TIME_RESET,
         HBL_RESPONSE_TIME_RESPONSE_MASK, P::kExact},
        {kLaserCtrl, "LASER_CTRL", A::kReadWrite, D::kLine, HBL_LASER_CTRL_RESET, kLaserCtrlFields, P::kExact},
        {kIssueLead, "ISSUE_LEAD", A::kReadWrite, D::kLine, HBL_ISSUE_LEAD_RESET, HBL_ISSUE_LEAD_ISSUE_LEAD_MASK,
         P::kExact},
        {kProfileCount, "PROFILE_COUNT", A::kReadWrite, D::kLine, kProfiles, HBL_PROFILE_COUNT_COUNT_MASK,
         P::kExact},
        {kUsStatus, "US_STATUS", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        // active follows the commits; pending is 0 with no grant
        {kProfileBank, "PROFILE_BANK", A::kCommand, D::kLine, 0, kBankCommit, P::kQuietLine},
        {kTodCtrl, "TOD_CTRL", A::kWriteOnly, D::kLine, 0, kTodCommands, P::kExact},
        {kTodSecLo, "TOD_SEC_LO", A::kReadOnly, D::kLine, 0, 0, P::kUnused},
        {kTodSecHi, "TOD_SEC_HI", A::kReadOnly, D::kLine, 0, 0, P::kUnused},
        {kTodNs, "TOD_NS", A::kReadOnly, D::kLine, 0, 0, P::kUnused},
        {kTodIncrLo, "TOD_INCR_LO", A::kReadWrite, D::kLine, kBuildValue, HBL_TOD_INCR_LO_INCR_MASK, P::kExact},
        {kTodIncrHi, "TOD_INCR_HI", A::kReadWrite, D::kLine, kBuildValue, HBL_TOD_INCR_HI_INCR_MASK, P::kExact},
        {kTodSetSecLo, "TOD_SET_SEC_LO", A::kReadWrite, D::kLine, 0, HBL_TOD_SET_SEC_LO_SEC_MASK, P::kExact},
        {kTodSetSecHi, "TOD_SET_SEC_HI", A::kReadWrite, D::kLine, 0, HBL_TOD_SET_SEC_HI_SEC_MASK, P::kExact},
        {kTodSetNs, "TOD_SET_NS", A::kReadWrite, D::kLine, 0, HBL_TOD_SET_NS_NS_MASK, P::kExact},
        {kTodStep, "TOD_STEP", A::kReadWrite, D::kLine, 0, HBL_TOD_STEP_STEP_MASK, P::kExact},
        {kTodCapSfcLo, "TOD_CAP_SFC_LO", A::kReadWrite, D::kLine, 0, HBL_TOD_CAP_SFC_LO_SFC_MASK, P::kExact},
        {kTodCapSfcHi, "TOD_CAP_SFC_HI", A::kReadWrite, D::kLine, 0, HBL_TOD_CAP_SFC_HI_SFC_MASK, P::kExact},
        // armed follows arm and disarm; done, missed and the captured time
        // stay 0 without a frame in sync
        {kTodCapStatus, "TOD_CAP_STATUS", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kTodCapSecLo, "TOD_CAP_SEC_LO", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kTodCapSecHi, "TOD_CAP_SEC_HI", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kTodCapNs, "TOD_CAP_NS", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
        {kTodCapFrac, "TOD_CAP_FRAC", A::kReadOnly, D::kLine, 0, 0, P::kQuietLine},
    };

    // counters read 0 before any frame or grant
    for (uint32_t i = 0; i < 20; i++)
      list.push_back({kCountersFirst + 4 * i, kCounterNames[i], A::kReadOnly, D::kLine, 0, 0,
                      P::kQuietLine});

    for (unsigned profile = 0; profile < kProfiles; profile++)
      for (unsigned field = 0; field < kProfileFields; field++)
        list.push_back({profile_address(profile, field),
                        "PROFILE" + std::to_string(profile) + "_" + kProfileFieldNames[field],
                        A::kReadWrite, D::kLine, 0, kProfileFieldMasks[field], P::kExact});
    return list;
  }();
  return map;
}

const RegInfo* find_register(uint32_t address) {
  const uint32_t offset = address & 0xFFC;
  for (const RegInfo& info : register_map())
    if (info.offset == offset) return &info;
  return nullptr;
}

bool is_profile_register(uint32_t offset) {
  return offset >= kProfileBase && offset < kProfileBase + kProfileStride * kProfiles &&
         find_register(offset) != nullptr;
}

std::string register_name(uint32_t address) {
  const RegInfo* info = find_register(address);
  char text[64];
  std::snprintf(text, sizeof(text), "%s (0x%03X)", info ? info->name.c_str() : "unlisted",
                address & 0xFFF);
  return text;
}

uint32_t build_value(int width, bool xgspon) {
  return HBL_FIELD_SET(HBL_BUILD_WIDTH, width) | (xgspon ? HBL_BUILD_XGSPON_MASK : 0) |
         HBL_FIELD_SET(HBL_BUILD_MAX_EQD_FRAMES, kMaxEqdFrames) | HBL_FIELD_SET(HBL_BUILD_PROFILES, kProfiles) |
         HBL_FIELD_SET(HBL_BUILD_MAX_PSYNC_DIST, kMaxPsyncDist) | HBL_FIELD_SET(HBL_BUILD_MAX_GRANTS, kMaxGrants);
}

uint64_t tod_incr_reset(int width) { return width == 32 ? kTodIncrW32 : kTodIncrW64; }

RegsModel::RegsModel(int width, bool xgspon) : width_(width), xgspon_(xgspon) { reset_line(); }

void RegsModel::set_signal_present(bool present) { signal_present_ = present; }

void RegsModel::reset_line() {
  stored_.clear();
  for (const RegInfo& info : register_map())
    if (info.access == Access::kReadWrite && !is_profile_register(info.offset))
      stored_[info.offset] = info.reset;
  // the reset distance is limited to the build's maximum, as a write is
  stored_[kSyncCtrl] = write_value(kSyncCtrl, stored_[kSyncCtrl]);
  const uint64_t incr = tod_incr_reset(width_);
  stored_[kTodIncrLo] = static_cast<uint32_t>(incr);
  stored_[kTodIncrHi] = static_cast<uint32_t>(incr >> 32);
  for (auto& bank : banks_) bank.clear();
  active_bank_ = 0;
  armed_ = false;
  armed_known_ = true;
  signal_lost_raised_ = false;
}

// The crossing logic and CDC_STATUS return to reset, apart from the clock
// stop force. Whether the sticky stopped bit lives with the force is left
// open, so it is not compared after an APB reset that finds it set.
void RegsModel::reset_apb() {
  timeout_ = false;
  pending_ = false;
  if (stopped_ || line_stopped_) cdc_unknown_ |= kCdcStopped;
}

bool RegsModel::predict_write_error(uint32_t address, uint8_t strobe) const {
  const RegInfo* info = find_register(address);
  if (!info) return true;
  if ((strobe & 0xF) != 0xF) return true;
  if (info->domain == Domain::kLine && (line_in_reset_ || pending_)) return true;
  return false;
}

bool RegsModel::predict_read_error(uint32_t address) const {
  const RegInfo* info = find_register(address);
  if (!info) return true;
  if (info->domain == Domain::kLine && (line_in_reset_ || pending_)) return true;
  return false;
}

uint32_t RegsModel::write_value(uint32_t offset, uint32_t data) {
  const RegInfo* info = find_register(offset);
  uint32_t value = data & info->write_mask;
  switch (info->offset) {
    case kSyncCtrl: {
      const uint32_t distance = HBL_FIELD_GET(value, HBL_SYNC_CTRL_PSYNC_DIST);
      if (distance > kMaxPsyncDist)
        value = (value & ~HBL_SYNC_CTRL_PSYNC_DIST_MASK) | HBL_FIELD_SET(HBL_SYNC_CTRL_PSYNC_DIST, kMaxPsyncDist);
      break;
    }
    case kEqDelay:
      value = std::min(value, kEqDelayMax);
      break;
    case kIssueLead:
      value = std::max(value, kIssueLeadMin);
      break;
    case kProfileCount:
      value = std::clamp(value, 1u, kProfiles);
      break;
    case kTodSetNs:
      value = std::min(value, kTodNsMax);
      break;
    case kTodStep: {
      const int64_t step = static_cast<int32_t>(value);
      const int64_t limit = kTodStepMax;
      value = static_cast<uint32_t>(static_cast<int32_t>(std::clamp(step, -limit, limit)));
      break;
    }
    default:
      break;
  }
  return value;
}

void RegsModel::apply_write(uint32_t address, uint32_t data) {
  const RegInfo* info = find_register(address);
  if (!info) return;
  switch (info->access) {
    case Access::kReadWrite:
      set_stored(info->offset, write_value(info->offset, data));
      break;
    case Access::kReadW1c:
      if (info->offset == kCdcStatus) {
        if (data & kCdcTimeout) timeout_ = false;
        if (data & kCdcStopped) {
          stopped_ = false;
          cdc_unknown_ &= ~kCdcStopped;
        }
      }
      if (info->offset == kIrqStatus && (data & kEvSignalLost)) signal_lost_raised_ = false;
      break;
    case Access::kCommand:
      if (data & kBankCommit) active_bank_ ^= 1;
      break;
    case Access::kWriteOnly:
      if (info->offset == kTodCtrl) {
        // arm and disarm together are not specified
        if ((data & kTodArm) && (data & kTodDisarm)) {
          armed_known_ = false;
        } else if (data & (kTodArm | kTodDisarm)) {
          armed_ = (data & kTodArm) != 0;
          armed_known_ = true;
        }
      }
      break;
    case Access::kReadOnly:
      break;
  }
}

Expect RegsModel::expect_read(uint32_t address) const {
  Expect expect;
  const RegInfo* info = find_register(address);
  if (!info) {
    expect.error = true;
    expect.value = 0;
    return expect;
  }
  expect.error = predict_read_error(address);
  if (expect.error) {
    expect.compare = 0;
    return expect;
  }
  switch (info->offset) {
    case kId:
      expect.value = info->reset;
      break;
    case kBuild:
      expect.value = build_value(width_, xgspon_);
      break;
    case kCdcStatus:
      expect.value = (line_in_reset_ ? kCdcLineReset : 0) | (timeout_ ? kCdcTimeout : 0) |
                     (pending_ ? kCdcPending : 0) | (line_stopped_ ? kCdcLineStopped : 0) |
                     (stopped_ ? kCdcStopped : 0);
      expect.compare = ~cdc_unknown_;
      break;
    case kSyncStatus:
      // hunt at offset 0; rx_sd low holds loss of signal
      expect.value = signal_present_ ? 0 : kSyncLos;
      if (loss_unknown_) expect.compare = ~kSyncLos;
      break;
    case kIrqStatus:
      expect.value = signal_lost_raised_ ? kEvSignalLost : 0;
      if (!signal_present_ || loss_unknown_) expect.compare = ~kEvSignalLost;
      break;
    case kProfileBank:
      expect.value = active_bank_;
      break;
    case kTodSecLo:
      expect.compare = 0;
      break;
    case kTodSecHi:
      expect.compare = ~HBL_TOD_SEC_HI_SEC_MASK;
      break;
    case kTodNs:
      expect.compare = ~HBL_TOD_NS_NS_MASK;
      break;
    case kTodCapStatus:
      expect.value = armed_ ? kCapArmed : 0;
      if (!armed_known_) expect.compare = ~kCapArmed;
      break;
    default:
      expect.value = info->access == Access::kReadWrite ? stored(info->offset) : 0;
      break;
  }
  return expect;
}

uint32_t RegsModel::stored(uint32_t address) const {
  const uint32_t offset = address & 0xFFC;
  if (is_profile_register(offset)) return bank_value(active_bank_ ^ 1, offset);
  const auto found = stored_.find(offset);
  return found == stored_.end() ? 0 : found->second;
}

void RegsModel::set_stored(uint32_t address, uint32_t value) {
  const uint32_t offset = address & 0xFFC;
  if (is_profile_register(offset))
    banks_[active_bank_ ^ 1][offset] = value;
  else if (stored_.count(offset))
    stored_[offset] = value;
}

uint32_t RegsModel::bank_value(unsigned bank, uint32_t offset) const {
  const auto found = banks_[bank & 1].find(offset & 0xFFC);
  return found == banks_[bank & 1].end() ? 0 : found->second;
}

void RegsChecker::check_wait_states(uint32_t address) {
  const RegInfo* info = find_register(address);
  if (!info || info->domain != Domain::kApb) return;
  if (h_.apb_last_cycles() != 2)
    h_.fail(register_name(address) + " took " + std::to_string(h_.apb_last_cycles()) +
            " pclk cycles, expected 2 (no wait state)");
}

uint32_t RegsChecker::read(uint32_t address, const std::string& where) {
  uint32_t data = 0;
  const bool error = h_.apb_read(address, data);
  if (h_.apb_last_abandoned()) return data;
  const Expect expect = m_.expect_read(address);
  const std::string what = where + ": read " + register_name(address);
  if (error != expect.error) {
    h_.fail(what + (error ? " ended with PSLVERR" : " did not end with PSLVERR"));
    return data;
  }
  if (!error && ((data ^ expect.value) & expect.compare))
    h_.fail(what + " gave " + hex(data) + ", expected " + hex(expect.value) + " (mask " +
            hex(expect.compare) + ")");
  if (!find_register(address) && data != 0)
    h_.fail(what + " gave " + hex(data) + ", an unlisted address reads 0");
  if (!error) check_wait_states(address);
  return data;
}

bool RegsChecker::write(uint32_t address, uint32_t data, uint8_t strobe,
                        const std::string& where) {
  const bool error = h_.apb_write(address, data, strobe);
  if (h_.apb_last_abandoned()) return error;
  const bool expected = m_.predict_write_error(address, strobe);
  if (error != expected) {
    char text[32];
    std::snprintf(text, sizeof(text), " strobe 0x%X", strobe & 0xF);
    h_.fail(where + ": write " + hex(data) + " to " + register_name(address) + text +
            (error ? " ended with PSLVERR" : " did not end with PSLVERR"));
  }
  if (!error && !expected) {
    m_.apply_write(address, data);
    check_wait_states(address);
  }
  return error;
}

void RegsChecker::read_all(const std::string& where) {
  for (const RegInfo& info : register_map()) read(info.offset, where);
}

void RegsChecker::write_all_random(const std::string& where) {
  for (const RegInfo& info : register_map())
    if (info.access == Access::kReadWrite)
      write(info.offset, static_cast<uint32_t>(h_.random()), 0xF, where);
}

}  // namespace regs
