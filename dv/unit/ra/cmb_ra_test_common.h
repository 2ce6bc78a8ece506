#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

namespace cmb::ra_test {

// RESULTS
inline int passed = 0;
inline int failed = 0;

inline void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    passed++;
    std::printf("PASS %s\n", name.c_str());
  } else {
    failed++;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : "  ", detail.c_str());
  }
}

// RANDOM NUMBERS
// splitmix64 keeps the streams independent of the C++ library
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed) {}
  uint64_t next() {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t n) { return n ? static_cast<uint32_t>(next() % n) : 0; }
  uint32_t range(uint32_t lo, uint32_t hi) { return lo + below(hi - lo + 1); }
  bool chance(uint32_t percent) { return below(100) < percent; }
};

}  // namespace cmb::ra_test
