#ifndef HBL_DV_TOP_TOD_REGS_H
#define HBL_DV_TOP_TOD_REGS_H

#include <cstdint>

#include "common.h"

// time-of-day registers, the capture event and the capture status bits
constexpr uint32_t kRegTodCtrl = HBL_TOD_CTRL_OFFSET;
constexpr uint32_t kRegTodSecLo = HBL_TOD_SEC_LO_OFFSET;
constexpr uint32_t kRegTodSecHi = HBL_TOD_SEC_HI_OFFSET;
constexpr uint32_t kRegTodNs = HBL_TOD_NS_OFFSET;
constexpr uint32_t kRegTodIncrLo = HBL_TOD_INCR_LO_OFFSET;
constexpr uint32_t kRegTodIncrHi = HBL_TOD_INCR_HI_OFFSET;
constexpr uint32_t kRegTodSetSecLo = HBL_TOD_SET_SEC_LO_OFFSET;
constexpr uint32_t kRegTodSetSecHi = HBL_TOD_SET_SEC_HI_OFFSET;
constexpr uint32_t kRegTodSetNs = HBL_TOD_SET_NS_OFFSET;
constexpr uint32_t kRegTodStep = HBL_TOD_STEP_OFFSET;
constexpr uint32_t kRegTodCapSfcLo = HBL_TOD_CAP_SFC_LO_OFFSET;
constexpr uint32_t kRegTodCapSfcHi = HBL_TOD_CAP_SFC_HI_OFFSET;
constexpr uint32_t kRegTodCapStatus = HBL_TOD_CAP_STATUS_OFFSET;
constexpr uint32_t kRegTodCapSecLo = HBL_TOD_CAP_SEC_LO_OFFSET;
constexpr uint32_t kRegTodCapSecHi = HBL_TOD_CAP_SEC_HI_OFFSET;
constexpr uint32_t kRegTodCapNs = HBL_TOD_CAP_NS_OFFSET;
constexpr uint32_t kRegTodCapFrac = HBL_TOD_CAP_FRAC_OFFSET;

constexpr uint32_t kEvTodCapture = HBL_IRQ_TOD_CAPTURE;
constexpr uint32_t kCapArmed = HBL_TOD_CAP_STATUS_ARMED_MASK;
constexpr uint32_t kCapDone = HBL_TOD_CAP_STATUS_DONE_MASK;
constexpr uint32_t kCapMissed = HBL_TOD_CAP_STATUS_MISSED_MASK;

#endif
