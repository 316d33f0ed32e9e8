#ifndef HBL_DV_TOP_TOD_REGS_H
#define HBL_DV_TOP_TOD_REGS_H

#include <cstdint>

// time-of-day registers, the capture event and the capture status bits
constexpr uint32_t kRegTodCtrl = 0x300;
constexpr uint32_t kRegTodSecLo = 0x304;
constexpr uint32_t kRegTodSecHi = 0x308;
constexpr uint32_t kRegTodNs = 0x30C;
constexpr uint32_t kRegTodIncrLo = 0x310;
constexpr uint32_t kRegTodIncrHi = 0x314;
constexpr uint32_t kRegTodSetSecLo = 0x318;
constexpr uint32_t kRegTodSetSecHi = 0x31C;
constexpr uint32_t kRegTodSetNs = 0x320;
constexpr uint32_t kRegTodStep = 0x324;
constexpr uint32_t kRegTodCapSfcLo = 0x328;
constexpr uint32_t kRegTodCapSfcHi = 0x32C;
constexpr uint32_t kRegTodCapStatus = 0x330;
constexpr uint32_t kRegTodCapSecLo = 0x334;
constexpr uint32_t kRegTodCapSecHi = 0x338;
constexpr uint32_t kRegTodCapNs = 0x33C;
constexpr uint32_t kRegTodCapFrac = 0x340;

constexpr uint32_t kEvTodCapture = 1u << 18;
constexpr uint32_t kCapArmed = 1u << 0;
constexpr uint32_t kCapDone = 1u << 1;
constexpr uint32_t kCapMissed = 1u << 2;

#endif
