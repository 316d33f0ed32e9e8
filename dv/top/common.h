#ifndef HBL_DV_TOP_COMMON_H
#define HBL_DV_TOP_COMMON_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>

// offsets and fields from the header that software sees, so the tests check it too
#include "hbl_onu_phy_regs.h"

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
