#include "regs_model.h"

#include <cstdio>

namespace regs {

const std::vector<RegInfo>& register_map() {
  static const std::vector<RegInfo> map = [] {
    std::vector<RegInfo> list = {
        {kId, "ID", Access::kReadOnly, Domain::kApb, 0x48424C01, 0, false},
        {kBuild, "BUILD", Access::kReadOnly, Domain::kApb, 0, 0, false},
        {kCdcStatus, "CDC_STATUS", Access::kReadW1c, Domain::kApb, 0, kCdcTimeout, false},
        {kSyncCtrl, "SYNC_CTRL", Access::kReadWrite, Domain::kLine, 0x00003120, 0xF771, false},
        {kLosCtrl, "LOS_CTRL", Access::kReadWrite, Domain::kLine, 0x00000040, 0xFFFF, false},
        {kSyncStatus, "SYNC_STATUS", Access::kReadOnly, Domain::kLine, 0, 0, true},
        {kSfcLo, "SFC_LO", Access::kReadOnly, Domain::kLine, 0, 0, true},
        {kSfcHi, "SFC_HI", Access::kReadOnly, Domain::kLine, 0, 0, true},
        {kPonidLo, "PONID_LO", Access::kReadOnly, Domain::kLine, 0, 0, true},
        {kPonidHi, "PONID_HI", Access::kReadOnly, Domain::kLine, 0, 0, true},
        {kIrqStatus, "IRQ_STATUS", Access::kReadW1c, Domain::kLine, 0, kEvAll, true},
        {kIrqEnable, "IRQ_ENABLE", Access::kReadWrite, Domain::kLine, 0, kEvAll, false},
        {kBerInterval, "BER_INTERVAL", Access::kReadWrite, Domain::kLine, 0x00001F40, 0xFFFF,
         false},
        {kSfSet, "SF_SET", Access::kReadWrite, Domain::kLine, 0xFFFFFFFF, 0xFFFFFFFF, false},
        {kSfClear, "SF_CLEAR", Access::kReadWrite, Domain::kLine, 0, 0xFFFFFFFF, false},
        {kSdSet, "SD_SET", Access::kReadWrite, Domain::kLine, 0xFFFFFFFF, 0xFFFFFFFF, false},
        {kSdClear, "SD_CLEAR", Access::kReadWrite, Domain::kLine, 0, 0xFFFFFFFF, false},
        {kStatsStatus, "STATS_STATUS", Access::kReadOnly, Domain::kLine, 0, 0, true},
        {kSnapshot, "SNAPSHOT", Access::kWriteOnly, Domain::kLine, 0, 0x1, false},
    };
    static const char* const counters[] = {
        "CORRECTED_SYMBOLS", "CORRECTED_BITS",  "UNCORRECTABLE_CWS", "FRAMES_DELIVERED",
        "FRAMES_DISCARDED",  "FRAMES_TRUNCATED", "PSYNC_MISSED",      "SFC_HEC_FAILS",
        "PONID_HEC_FAILS",   "SFC_JUMPS",        "BER_LAST"};
    for (uint32_t i = 0; i < 11; i++)
      list.push_back({kCountersFirst + 4 * i, counters[i], Access::kReadOnly, Domain::kLine, 0, 0,
                      true});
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

std::string register_name(uint32_t address) {
  const RegInfo* info = find_register(address);
  char text[48];
  std::snprintf(text, sizeof(text), "%s (0x%03X)", info ? info->name : "unlisted",
                address & 0xFFF);
  return text;
}

uint32_t build_value(int width, bool xgspon) {
  const uint32_t max_eqd_frames = 4;
  const uint32_t profiles = 4;
  const uint32_t max_psync_dist = 4;
  const uint32_t max_grants = 32;
  return static_cast<uint32_t>(width) | (xgspon ? 1u << 8 : 0) | (max_eqd_frames << 12) |
         (profiles << 16) | (max_psync_dist << 20) | (max_grants << 24);
}

RegsModel::RegsModel(int width, bool xgspon) : width_(width), xgspon_(xgspon) { reset_line(); }

void RegsModel::set_signal_present(bool present) { signal_present_ = present; }

void RegsModel::reset_line() {
  for (const RegInfo& info : register_map())
    if (info.access == Access::kReadWrite) set_stored(info.offset, info.reset);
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
  if (offset == kSyncCtrl) {
    const uint32_t distance = (value >> 4) & 0x7;
    if (distance > kMaxPsyncDist) value = (value & ~0x70u) | (kMaxPsyncDist << 4);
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
      if (info->offset == kCdcStatus && (data & kCdcTimeout)) timeout_ = false;
      break;
    case Access::kReadOnly:
    case Access::kWriteOnly:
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
                     (pending_ ? kCdcPending : 0);
      break;
    case kSyncStatus:
      // hunt at offset 0; rx_sd low holds loss of signal
      expect.value = signal_present_ ? 0 : kSyncLos;
      break;
    case kIrqStatus:
      expect.value = 0;
      if (!signal_present_) expect.compare = ~kEvSignalLost;
      break;
    default:
      expect.value = info->access == Access::kReadWrite ? stored(info->offset) : 0;
      break;
  }
  return expect;
}

uint32_t RegsModel::stored(uint32_t address) const {
  switch (address & 0xFFC) {
    case kSyncCtrl:
      return sync_ctrl_;
    case kLosCtrl:
      return los_ctrl_;
    case kIrqEnable:
      return irq_enable_;
    case kBerInterval:
      return ber_interval_;
    case kSfSet:
      return sf_set_;
    case kSfClear:
      return sf_clear_;
    case kSdSet:
      return sd_set_;
    case kSdClear:
      return sd_clear_;
    default:
      return 0;
  }
}

void RegsModel::set_stored(uint32_t address, uint32_t value) {
  switch (address & 0xFFC) {
    case kSyncCtrl:
      sync_ctrl_ = value;
      break;
    case kLosCtrl:
      los_ctrl_ = value;
      break;
    case kIrqEnable:
      irq_enable_ = value;
      break;
    case kBerInterval:
      ber_interval_ = value;
      break;
    case kSfSet:
      sf_set_ = value;
      break;
    case kSfClear:
      sf_clear_ = value;
      break;
    case kSdSet:
      sd_set_ = value;
      break;
    case kSdClear:
      sd_clear_ = value;
      break;
    default:
      break;
  }
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08X", value);
  return text;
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
