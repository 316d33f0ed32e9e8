#ifndef HBL_DV_TOP_COMMON_H
#define HBL_DV_TOP_COMMON_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>

// Offsets and fields come from the header that software sees, so that every
// test checks it as well. The path is relative to this file because the
// harness build adds no include folder outside dv/.
#include "../../sw/hbl_onu_phy_regs.h"

// a field by its name in the header, as HBL_FIELD_GET(status, HBL_SYNC_STATUS_LOS)
#define HBL_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define HBL_FIELD_SET(field, value) (static_cast<uint32_t>(value) << field##_SHIFT)

inline std::string num(uint64_t value) { return std::to_string(value); }

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

#endif
