#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "../pds_model.h"

namespace pds::test {

// COUNTS
inline unsigned passed = 0;
inline unsigned failed = 0;

inline void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

inline void check_eq(uint64_t got, uint64_t want, const std::string& name) {
  char text[80];
  std::snprintf(text, sizeof text, "(expected 0x%llx, got 0x%llx)", static_cast<unsigned long long>(want),
                static_cast<unsigned long long>(got));
  check(got == want, name, text);
}

// LANES
inline uint16_t lane(const VReg& v, unsigned i) { return static_cast<uint16_t>(v[2 * i] | v[2 * i + 1] << 8); }

}  // namespace pds::test
