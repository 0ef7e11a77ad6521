#include <cstdio>
#include <cstring>
#include <random>
#include <set>

#include "da_model.h"

// "vectors" prints the values, "check" compares the encoder's and decoder's answers,
// "channels" compares site_channel with the package's function
int main(int argc, char** argv) {
  const unsigned long long kLimit = 1ull << 34;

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

    // every code, the midpoint to the next one and their neighbours
    for (unsigned code = 0; code < (1u << 15); ++code) {
      da::Sample sample;
      sample.exponent = code >> 11;
      sample.mantissa = code & 0x7ff;
      unsigned long long low = sample.wide();
      unsigned long long high = low;
      if (code + 1 < (1u << 15)) {
        da::Sample next;
        next.exponent = (code + 1) >> 11;
        next.mantissa = (code + 1) & 0x7ff;
        high = next.wide();
      }
      unsigned long long midpoint = (low + high + 1) / 2;
      for (unsigned long long value : {low, low + 1, midpoint - 1, midpoint}) {
        if (value < kLimit) values.insert(value);
      }
    }
    values.insert(kLimit - 1);
    for (unsigned long long value : values) std::printf("%llu\n", value);
    return 0;
  }

  if (argc == 2 && !std::strcmp(argv[1], "check")) {
    unsigned long long raw, wide;
    unsigned long lin;
    int cls, exponent, mantissa;
    long compared = 0, mismatches = 0;
    while (std::scanf("%llu %d %d %d %llu %lu", &raw, &cls, &exponent, &mantissa, &wide, &lin) == 6) {
      da::Sample sample = da::round_wide(raw, da::kClassValid);
      ++compared;
      if (sample.cls != cls || sample.exponent != exponent || sample.mantissa != mantissa ||
          sample.wide() != wide || sample.lin() != lin) {
        if (mismatches < 10) {
          std::printf("mismatch at %llu: e=%d m=%d wide %llu lin %lu, model e=%d m=%d wide %llu lin %u\n",
                      raw, exponent, mantissa, wide, lin, sample.exponent, sample.mantissa,
                      static_cast<unsigned long long>(sample.wide()), sample.lin());
        }
        ++mismatches;
      }
    }
    bool ok = compared > 150000 && mismatches == 0;
    std::printf("%ld values compared with the encoder and decoder\n", compared);
    std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
    return ok ? 0 : 1;
  }

  // Lines of pattern, phase, CFA order, row, column and the package's channel
  if (argc == 2 && !std::strcmp(argv[1], "channels")) {
    int pattern, phase, cfa, row, col, channel;
    long compared = 0, mismatches = 0;
    while (std::scanf("%d %d %d %d %d %d", &pattern, &phase, &cfa, &row, &col, &channel) == 6) {
      // Sites 4 apart share the channel, so the model is also asked one tile away
      for (int shift : {0, 4, -4}) {
        int model = da::site_channel(pattern, phase, cfa, col + shift, row - shift);
        ++compared;
        if (model != channel) {
          if (mismatches < 10) {
            std::printf("channel mismatch: pattern %d phase %d cfa %d row %d col %d, package %d, model %d\n",
                        pattern, phase, cfa, row - shift, col + shift, channel, model);
          }
          ++mismatches;
        }
      }
    }
    bool ok = compared == 3 * 4 * 16 * 4 * 16 && mismatches == 0;
    std::printf("%ld site channels compared with the package\n", compared);
    std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
    return ok ? 0 : 1;
  }

  std::fprintf(stderr, "usage: pkg_round_check vectors|check|channels\n");
  return 2;
}
