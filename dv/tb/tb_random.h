#pragma once

#include <cstdint>

namespace tb {

// Seeded generator shared by the bus models and the tests (splitmix64).
class Random {
 public:
  explicit Random(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) { state_ = seed ^ 0x6a09e667f3bcc909ull; }

  uint64_t next() {
    uint64_t value = (state_ += 0x9e3779b97f4a7c15ull);
    value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
    value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
    return value ^ (value >> 31);
  }

  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(next() % bound) : 0; }

  int range(int low, int high) { return low + static_cast<int>(below(static_cast<uint32_t>(high - low + 1))); }

  double uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }

  bool chance(double probability) { return probability > 0.0 && uniform() < probability; }

 private:
  uint64_t state_ = 0;
};

}  // namespace tb
