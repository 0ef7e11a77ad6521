#include <cstdio>
#include <cstring>
#include <random>
#include <set>

#include "da_model.h"

// "vectors" prints the values, "check" compares the package's answers
int main(int argc, char** argv) {
  if (argc == 2 && !std::strcmp(argv[1], "vectors")) {
    std::set<unsigned long long> values;
    std::mt19937_64 random(3);
    for (int bits = 1; bits <= 34; ++bits) {
      for (int i = 0; i < 3000; ++i) values.insert(random() & ((1ull << bits) - 1));
    }
    for (int bit = 0; bit < 34; ++bit) {
      for (long long delta : {-1, 0, 1}) {
        long long value = (1ll << bit) + delta;
        if (value >= 0 && value < (1ll << 34)) values.insert(value);
      }
    }
    for (unsigned long long value : values) std::printf("%llu\n", value);
    return 0;
  }

  if (argc == 2 && !std::strcmp(argv[1], "check")) {
    unsigned long long raw;
    int cls, exponent, mantissa;
    long compared = 0, mismatches = 0;
    while (std::scanf("%llu %d %d %d", &raw, &cls, &exponent, &mantissa) == 4) {
      da::Sample sample = da::round_wide(raw, da::kClassValid);
      ++compared;
      if (sample.cls != cls || sample.exponent != exponent || sample.mantissa != mantissa) {
        if (mismatches < 10) std::printf("mismatch at %llu\n", raw);
        ++mismatches;
      }
    }
    bool ok = compared > 60000 && mismatches == 0;
    std::printf("%ld values compared with the package\n", compared);
    std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
    return ok ? 0 : 1;
  }

  std::fprintf(stderr, "usage: pkg_round_check vectors|check\n");
  return 2;
}
