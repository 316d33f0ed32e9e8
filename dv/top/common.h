#ifndef HBL_DV_TOP_COMMON_H
#define HBL_DV_TOP_COMMON_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>

inline std::string num(uint64_t value) { return std::to_string(value); }

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

#endif
