#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "da_model.h"
#include "da_stages.h"
#include "tb_stream.h"

using namespace da;

// CHECK HARNESS
namespace {

int passed = 0;
int failed = 0;
int group_failures = 0;

void check(bool condition, const std::string& what) {
  if (condition) return;
  ++group_failures;
  if (group_failures <= 10) std::printf("  FAIL %s\n", what.c_str());
}

void run(const char* name, const std::function<void()>& body) {
  group_failures = 0;
  body();
  if (group_failures) {
    ++failed;
    std::printf("FAIL %s (%d checks)\n", name, group_failures);
  } else {
    ++passed;
    std::printf("ok   %s\n", name);
  }
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

RawFrame flat_frame(int width, int height, uint16_t level) {
  RawFrame frame;
  frame.width = width;
  frame.height = height;
  for (auto& plane : frame.raw) plane.assign(size_t(width) * height, level);
  return frame;
}

void write_frame_size(Model& model, int width, int height) {
  model.apb_write(reg::kShadowBase, width | (uint32_t(height) << 16));
}

// Every sample value in code order, for a nearest search independent of round_wide
std::vector<uint64_t> all_sample_values() {
  std::vector<uint64_t> values;
  for (int e = 0; e < 16; ++e) {
    for (int m = 0; m < 2048; ++m) values.push_back(Sample{kClassValid, uint8_t(e), uint16_t(m)}.wide());
  }
  return values;
}

Sample nearest_sample(const std::vector<uint64_t>& values, uint64_t wide) {
  auto upper = std::lower_bound(values.begin(), values.end(), wide);
  size_t index;
  if (upper == values.end()) {
    index = values.size() - 1;
  } else if (upper == values.begin() || *upper == wide) {
    index = upper - values.begin();
  } else {
    uint64_t above = *upper - wide;
    uint64_t below = wide - *(upper - 1);
    index = (above <= below) ? upper - values.begin() : upper - values.begin() - 1;
  }
  return Sample{kClassValid, uint8_t(index / 2048), uint16_t(index % 2048)};
}

}  // namespace

// HDR SAMPLE
static void test_sample_format() {
  // Segment table against the figures of the interface specification
  check(segment_base(0) == 16384 && segment_step(0) == 30, "first segment");
  check(segment_step(79) == 931, "step of the last segment");
  check((Sample{0, 0, 2047}.wide()) == 523629, "last exponent-0 code");
  check((Sample{0, 1, 0}.wide()) == (uint64_t(1) << 19), "first code of exponent 1");
  check((Sample{0, 1, 0}.wide()) - (Sample{0, 0, 2047}.wide()) == 659, "gap above exponent 0");
  for (int s = 0; s < kSegments; ++s) {
    check(segment_step(s) * 1e6 <= 1854.0 * segment_base(s), "step within 0.1854 % at " + std::to_string(s));
    double start = std::ldexp(1.0, 14) * std::exp2(s / 16.0);
    check(std::fabs(segment_base(s) / start - 1.0) < 0.01, "segment " + std::to_string(s) + " near 2^(s/16)");
  }

  // Code order and spacing
  std::vector<uint64_t> values = all_sample_values();
  bool ordered = true;
  double worst_half_gap = 0;
  for (size_t i = 1; i < values.size(); ++i) {
    ordered &= values[i] > values[i - 1];
    if (values[i - 1] >= 16384) {
      worst_half_gap = std::max(worst_half_gap, 0.5 * double(values[i] - values[i - 1]) / double(values[i - 1]));
    }
  }
  check(ordered, "codes order the values strictly");
  check(worst_half_gap <= 0.000927, "half gap from 1 up at most 0.0927 %");
  check(Sample{0, 0, 127}.wide() == 127 * 128 && Sample{0, 0, 128}.wide() == 16384, "linear part and segment 0");
  check(Sample{0, 0, 152}.wide() == segment_base(1), "segment 1 starts at code 152");

  // L, value and the largest sample
  check(Sample{0, 15, 2047}.wide() == kWideMax && Sample{0, 15, 2047}.lin() == kLinMax, "largest sample");
  check(Sample{0, 15, 2047}.value() == 4095.0 * 256, "largest value 4095 * 2^8");
  check(Sample{0, 0, 129}.lin() == (16384 + 30 + 128) / 256, "L rounds W to 2^-6");
  for (uint64_t index = 0; index < values.size(); ++index) {
    Sample sample{kClassValid, uint8_t(index / 2048), uint16_t(index % 2048)};
    if (sample.exponent) check(uint64_t(sample.lin()) << 8 == sample.wide(), "L exact for e >= 1");
    check(sample.value() == std::ldexp(double(sample.wide()), -14), "value is W / 2^14");
  }
}

static void test_rounding() {
  std::vector<uint64_t> values = all_sample_values();
  for (uint64_t index = 0; index < values.size(); ++index) {
    Sample sample{kClassSaturated, uint8_t(index / 2048), uint16_t(index % 2048)};
    check(round_wide(sample.wide(), kClassSaturated) == sample, "exact sample " + hex(sample.bits()));
  }

  // Worked cases
  check(round_wide(63, 0) == Sample{0, 0, 0}, "below half of the first step");
  check(round_wide(64, 0) == Sample{0, 0, 1}, "half of the first step rounds up");
  check(round_wide(16384 + 14, 0) == Sample{0, 0, 128}, "below half of the first segment step");
  check(round_wide(16384 + 15, 0) == Sample{0, 0, 129}, "tie in segment 0 rounds up");
  check(round_wide(523629 + 329, 0) == Sample{0, 0, 2047}, "below the middle of the gap");
  check(round_wide(523629 + 330, 0) == Sample{0, 1, 0}, "above the middle of the gap");
  check(round_wide((uint64_t(2048 + 5) << 9) + 256, 0) == Sample{0, 2, 6}, "tie in binade 2 rounds up");
  check(round_wide((uint64_t(4095) << 9) + 256, 0) == Sample{0, 3, 0}, "tie at the top of a binade carries");
  check(round_wide(kWideMax + (1u << 21), 0) == Sample{0, 15, 2047}, "tie above the largest sample clamps");
  check(round_wide((uint64_t(1) << 34) - 1, 1) == Sample{1, 15, 2047}, "34-bit maximum clamps");

  // The first value that rounds up between every two neighbouring codes
  for (size_t index = 0; index + 1 < values.size(); ++index) {
    uint64_t first_up = values[index] + (values[index + 1] - values[index] + 1) / 2;
    Sample lower{0, uint8_t(index / 2048), uint16_t(index % 2048)};
    Sample upper{0, uint8_t((index + 1) / 2048), uint16_t((index + 1) % 2048)};
    check(round_wide(first_up, 0) == upper, "half way up from " + hex(values[index]));
    check(round_wide(first_up - 1, 0) == lower, "just below half way from " + hex(values[index]));
  }

  std::mt19937_64 random(1);
  for (int i = 0; i < 400000; ++i) {
    int bits = 1 + random() % 34;
    uint64_t wide = random() & ((uint64_t(1) << bits) - 1);
    Sample expected = nearest_sample(values, wide);
    Sample got = round_wide(wide, kClassValid);
    check(got == expected, "nearest for " + hex(wide));
  }
}

// CODES
static void test_secded() {
  check(secded_encode(1, 12) == 0xF, "data bit 0 at position 3");
  check(secded_encode(1u << 11, 12) == 0x30003, "data bit 11 at position 17");
  check(secded_checks(12) == 5 && secded_checks(6) == 4 && secded_checks(4) == 3 &&
            secded_checks(11) == 4,
        "check bit counts");

  for (int data_bits : {4, 6, 11, 12}) {
    int width = data_bits + secded_checks(data_bits) + 1;
    for (uint32_t data = 0; data < (1u << data_bits); ++data) {
      uint32_t code = secded_encode(data, data_bits);
      check((code >> width) == 0, "codeword width");
      check(__builtin_popcount(code) % 2 == 0, "overall parity even");
      SecdedDecode clean = secded_decode(code, data_bits);
      check(clean.data == data && !clean.corrected && !clean.uncorrectable, "clean decode");
      for (int bit = 0; bit < width; ++bit) {
        SecdedDecode single = secded_decode(code ^ (1u << bit), data_bits);
        check(single.data == data && single.corrected && !single.uncorrectable,
              "single flip k=" + std::to_string(data_bits) + " bit " + std::to_string(bit));
        for (int other = bit + 1; other < width; ++other) {
          SecdedDecode twice = secded_decode(code ^ (1u << bit) ^ (1u << other), data_bits);
          check(twice.uncorrectable && !twice.corrected, "double flip detected");
        }
      }
    }
  }
}

static void test_pair_word() {
  std::mt19937 random(2);
  for (int trial = 0; trial < 2000; ++trial) {
    uint16_t a = random() & 0xFFF, b = random() & 0xFFF;
    uint64_t word = pair_encode(a, b);
    check((word >> 36) == 0, "36-bit word");
    check(((word >> 0) & 1) == (secded_encode(a, 12) & 1), "bit 0 is A bit 0");
    check(((word >> 1) & 1) == (secded_encode(b, 12) & 1), "bit 1 is B bit 0");
    for (int bit = 0; bit < 36; ++bit) {
      auto single = pair_decode(word ^ (uint64_t(1) << bit));
      check(single[0].data == a && single[1].data == b, "pair single flip");
      if (bit < 35) {
        auto adjacent = pair_decode(word ^ (uint64_t(3) << bit));
        check(adjacent[0].data == a && adjacent[1].data == b && adjacent[0].corrected &&
                  adjacent[1].corrected,
              "pair adjacent double flip corrected");
      }
    }
  }
}

static void test_protected_word() {
  check(prot_encode(Sample{0, 0, 1}) == ((1u << 1) | (1u << 23)), "m0 and pe placement");
  check(prot_encode(Sample{0, 0, 2}) == ((1u << 3) | (1u << 22)), "m1 and po placement");
  check(prot_encode(Sample{0, 0, 1u << 10}) == ((1u << 21) | (1u << 23)), "m10 placement");
  uint32_t head = secded_encode(5 | (2 << 4), 6);
  uint32_t head_bits = 0;
  for (int i = 0; i < 11; ++i) head_bits |= ((head >> i) & 1) << (2 * i);
  check(prot_encode(Sample{2, 5, 0}) == head_bits, "head on even bits");

  for (uint32_t bits = 0; bits < (1u << 17); ++bits) {
    Sample sample = Sample::from_bits(bits);
    uint32_t word = prot_encode(sample);
    ProtDecode clean = prot_decode(word);
    check(clean.sample == sample && !clean.corrected && !clean.head_fail && !clean.mantissa_fail,
          "clean protected word");

    for (int bit = 0; bit < 24; ++bit) {
      for (uint32_t mask : {1u << bit, bit < 23 ? 3u << bit : 0u}) {
        if (!mask) continue;
        ProtDecode got = prot_decode(word ^ mask);
        bool head_ok = got.sample.exponent == sample.exponent && got.sample.cls == sample.cls;
        bool mantissa_ok = got.sample.mantissa == sample.mantissa;
        check(got.head_fail || head_ok, "head never silently wrong " + hex(mask));
        check(got.mantissa_fail || mantissa_ok, "mantissa never silently wrong " + hex(mask));
        check(!got.head_fail, "single or adjacent flips never fail the head");
        bool head_hit = false;
        for (int i = 0; i < 11; ++i) head_hit |= (mask >> (2 * i)) & 1;
        check(got.corrected == head_hit, "head flip reported corrected " + hex(mask));
        check(got.mantissa_fail == ((mask & (0xAAAAAAu | (1u << 22))) != 0),
              "mantissa flip flagged " + hex(mask));
      }
    }
  }

}

// REFERENCE WORD
namespace {

// Check matrix of the interface specification, one string per data bit,
// rows E, O and 0 to 4
const char* const kReferenceTable[14] = {
    "x.xx...",  // m[0]
    ".xx..x.",  // m[1]
    "x...xx.",  // m[2]
    ".x.x.x.",  // m[3]
    "x.x...x",  // m[4]
    ".x.x..x",  // m[5]
    "x..xx..",  // m[6]
    ".x..x.x",  // m[7]
    "x....xx",  // m[8]
    ".x.xx..",  // m[9]
    "x.x.x..",  // m[10]
    "..x..xx",  // h[0]
    "..x.x.x",  // h[1]
    "...xxx.",  // h[2]
};

// Word bit of each check row: pe, po, c[0] to c[4]
constexpr int kRowBit[7] = {23, 22, 27, 28, 29, 30, 31};

bool head_bit(int bit) { return bit < 22 && bit % 2 == 0; }

}  // namespace

static void test_reference_word() {
  // Encoder against the table, over every mantissa and history
  for (uint32_t data = 0; data < (1u << 14); ++data) {
    Sample sample{2, 9, uint16_t(data & 0x7FF)};
    uint8_t history = uint8_t(data >> 11);
    uint32_t word = ref_encode(sample, history);
    check((word & 0xFFFFFF) == prot_encode(sample), "bits [23:0] are the protected word");
    check(((word >> 24) & 7) == history, "history in [26:24]");
    for (int row = 0; row < 7; ++row) {
      int parity = 0;
      for (int bit = 0; bit < 14; ++bit) parity ^= ((data >> bit) & 1) && kReferenceTable[bit][row] == 'x';
      check(int((word >> kRowBit[row]) & 1) == parity, "check row " + std::to_string(row) + " of " + hex(data));
    }
  }

  // Every word clean, every single flip corrected
  for (uint32_t data = 0; data < (1u << 20); ++data) {
    Sample sample = Sample::from_bits(data & 0x1FFFF);
    uint8_t history = uint8_t(data >> 17);
    uint32_t word = ref_encode(sample, history);
    RefDecode clean = ref_decode(word);
    check(clean.prot.sample == sample && clean.history == history && !clean.corrected && !clean.broken &&
              !clean.flagged,
          "clean reference word " + hex(word));
    for (int bit = 0; bit < 32; ++bit) {
      RefDecode got = ref_decode(word ^ (1u << bit));
      check(got.prot.sample == sample && got.history == history && got.corrected && !got.broken && !got.flagged,
            "single flip corrected, bit " + std::to_string(bit) + " of " + hex(word));
    }
  }

  // Every pair of flips, on every mantissa and history
  for (uint32_t data = 0; data < (1u << 14); ++data) {
    Sample sample{uint8_t(data % 3), uint8_t((data / 3) % 16), uint16_t(data & 0x7FF)};
    uint8_t history = uint8_t(data >> 11);
    uint32_t word = ref_encode(sample, history);
    for (int first = 0; first < 32; ++first) {
      for (int second = first + 1; second < 32; ++second) {
        RefDecode got = ref_decode(word ^ (1u << first) ^ (1u << second));
        bool head_first = head_bit(first), head_second = head_bit(second);
        bool head_ok = got.prot.sample.exponent == sample.exponent && got.prot.sample.cls == sample.cls;
        bool code_ok = got.prot.sample.mantissa == sample.mantissa && got.history == history;
        std::string where = " at bits " + std::to_string(first) + ", " + std::to_string(second);
        if (head_first != head_second) {
          check(got.corrected && !got.broken && !got.flagged && head_ok && code_ok,
                "head and code flip corrected" + where);
        } else if (head_first) {
          check(got.broken && !got.flagged && code_ok, "double head flip broken" + where);
        } else {
          check(got.flagged && !got.broken && head_ok, "double code flip flagged" + where);
        }
        check(got.broken || head_ok, "head never silently wrong" + where);
        check(got.flagged || code_ok, "mantissa and history never silently wrong" + where);
      }
    }
  }

  // Release 1.0 word for comparisons
  uint32_t release = ref_encode_release_1_0(Sample{1, 7, 100}, 9);
  RefDecode old = ref_decode_release_1_0(release);
  check((release >> 24) == secded_encode(9, 4), "release 1.0 history code in [31:24]");
  check(old.prot.sample == (Sample{1, 7, 100}) && old.history == 9 && !old.flagged && !old.broken,
        "release 1.0 round trip");
  check(ref_decode_release_1_0(release ^ (3u << 24)).broken, "release 1.0 history double flip broken");
  check(ref_decode_release_1_0(release ^ (1u << 1)).flagged, "release 1.0 mantissa flip flagged");
  check(ref_decode(kCacheFlaggedWord).flagged && !ref_decode(kCacheFlaggedWord).broken,
        "FLAGGED_WORD decodes as flagged");
}

// PIPELINE
static void test_identity() {
  for (int level : {0, 1, 1000, 2000, 4094}) {
    Model model;
    model.finish_init();
    write_frame_size(model, 64, 16);
    model.apb_write(reg::kCtrl, 3);
    FrameResult result = model.run_frame(flat_frame(64, 16, level));
    bool merged_ok = true, rgb_ok = true, yuv_ok = true;
    for (size_t i = 0; i < result.merged.size(); ++i) {
      merged_ok &= result.merged[i].value() == level && result.merged[i].cls == kClassValid;
      merged_ok &= result.sdn[i] == result.merged[i];
      uint32_t lin = uint32_t(level) << 6;
      rgb_ok &= result.demosaic[i].r == lin && result.demosaic[i].g == lin &&
                result.demosaic[i].b == lin;
      rgb_ok &= result.ccm[i].r == lin && result.display[i].g == uint32_t(level);
      yuv_ok &= result.y[i] == std::min((level + 2) / 4, 1023);
    }
    for (size_t i = 0; i < result.u.size(); ++i) yuv_ok &= result.u[i] == 512 && result.v[i] == 512;
    check(merged_ok, "merged equals exposure 0 at level " + std::to_string(level));
    check(rgb_ok, "grey RGB at level " + std::to_string(level));
    check(yuv_ok, "grey YUV at level " + std::to_string(level));
    check(result.y.size() == 64 * 16 && result.u.size() == 32 * 8, "plane sizes");
  }

  // Saturated long exposure falls back to exposure 1
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kShadowBase + 4 * 13, 0x0100 | (0x0100u << 16));
  model.apb_write(reg::kCtrl, 3);
  RawFrame frame = flat_frame(64, 16, 4095);
  frame.raw[1].assign(64 * 16, 700);
  frame.raw[2].assign(64 * 16, 100);
  FrameResult result = model.run_frame(frame);
  check(result.merged[0].value() == 700 && result.merged[0].cls == kClassValid,
        "exposure 0 saturated takes exposure 1");

  // All saturated takes exposure 2 and is marked
  frame = flat_frame(64, 16, 4095);
  model.apb_write(reg::kShadowBase + 4 * 10, 4000);
  model.apb_write(reg::kCtrl, 3);
  result = model.run_frame(frame);
  check(result.merged[5].cls == kClassSaturated && result.merged[5].value() == 4095,
        "all saturated takes exposure 2");
}

static void test_colour_flat() {
  const uint16_t level_of[4] = {400, 1200, 1200, 2500};  // R, Gr, Gb, B
  for (int cfa = 0; cfa < 4; ++cfa) {
    Model model;
    model.finish_init();
    write_frame_size(model, 64, 16);
    model.apb_write(reg::kShadowBase + 4 * 1, uint32_t(cfa) << 16);
    model.apb_write(reg::kCtrl, 3);
    RawFrame frame = flat_frame(64, 16, 0);
    static const int kChannel[4][4] = {{0, 1, 2, 3}, {1, 0, 3, 2}, {2, 3, 0, 1}, {3, 2, 1, 0}};
    for (int y = 0; y < 16; ++y) {
      for (int x = 0; x < 64; ++x) {
        frame.raw[0][y * 64 + x] = level_of[kChannel[cfa][2 * (y & 1) + (x & 1)]];
      }
    }
    FrameResult result = model.run_frame(frame);
    bool ok = true;
    for (int y = 0; y < 16; ++y) {
      for (int x = 0; x < 64; ++x) {
        const Rgb& rgb = result.demosaic[y * 64 + x];
        ok &= rgb.r == uint32_t(level_of[0]) << 6 && rgb.g == uint32_t(level_of[1]) << 6 &&
              rgb.b == uint32_t(level_of[3]) << 6;
      }
    }
    check(ok, "colour-flat Bayer demosaics exactly, cfa " + std::to_string(cfa));
  }
}

static void test_tables_and_tone() {
  Tables defaults = Model::default_tables();
  for (int s = 0; s < 128; ++s) {
    int expected = int(std::floor(4095.0 * std::pow(s / 127.0, 0.75) + 0.5));
    check(defaults.tone[s] == expected, "tone default " + std::to_string(s) + " formula " +
                                            std::to_string(expected) + " table " +
                                            std::to_string(defaults.tone[s]));
  }
  for (int k = 0; k < 32; ++k) {
    int expected = int(std::lround(12.0 * std::sqrt(16.0 + std::ldexp(1.0, k - 12))));
    check(defaults.ghost[k] == expected, "ghost default " + std::to_string(k));
  }
  check(defaults.lsc.size() == 1156 && defaults.lsc[0] == 0x400, "LSC default unity");
  check(defaults.sdn.size() == 16 && defaults.sdn[3] == 0, "SDN default zero");

  // Worked values of the default curve
  const uint32_t kWorked[5][4] = {{64, 0, 64, 27},
                                  {4096, 16, 0, 866},
                                  {47168, 43, 132, 1834},
                                  {262080, 63, 255, 2449},
                                  {67092480, 127, 255, 4095}};
  for (const auto& row : kWorked) {
    int segment = 0, fraction = 0;
    tone_segment(row[0], &segment, &fraction);
    check(uint32_t(segment) == row[1] && uint32_t(fraction) == row[2],
          "segment of " + std::to_string(row[0]));
    check(tone_curve(defaults.tone, row[0]) == row[3], "curve at " + std::to_string(row[0]));
  }
  int segment = 0, fraction = 0;
  tone_segment(983040u * 64, &segment, &fraction);
  check(segment == 127 && fraction == 0, "segment 127 starts at 983,040");

  // Tone curve through the model on a flat frame, curve enabled
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kShadowBase + 4 * 25, 1);
  model.apb_write(reg::kCtrl, 3);
  FrameResult result = model.run_frame(flat_frame(64, 16, 704));
  check(result.display[0].r == 1818, "segment 43 start gives node 43");
  result = model.run_frame(flat_frame(64, 16, 4));
  check(result.display[0].g == 108, "segment 1 start gives node 1");
  result = model.run_frame(flat_frame(64, 16, 737));
  check(result.display[0].g == 1834, "mid grey interpolates in segment 43");
}

static void test_output_layout() {
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kShadowBase + 4 * 33, 0x1000);
  model.apb_write(reg::kShadowBase + 4 * 34, 0x12);
  model.apb_write(reg::kShadowBase + 4 * 35, 0x20000);
  model.apb_write(reg::kShadowBase + 4 * 37, 256 | (192u << 16));
  model.apb_write(reg::kCtrl, 3);
  FrameResult result = model.run_frame(flat_frame(64, 16, 2000));
  std::vector<ByteRow> y_rows = result.y_rows();
  std::vector<ByteRow> uv_rows = result.uv_rows();
  check(y_rows.size() == 16 && uv_rows.size() == 8, "row counts");
  check(y_rows[3].addr == 0x1200001000ull + 3 * 256, "Y row address");
  check(uv_rows[2].addr == 0x20000ull + 2 * 192, "UV row address");
  check(y_rows[0].bytes.size() == 128 && uv_rows[0].bytes.size() == 128, "row lengths");
  uint16_t y_container = uint16_t(500 << 6), uv_container = uint16_t(512 << 6);
  check(y_rows[0].bytes[0] == (y_container & 0xFF) && y_rows[0].bytes[1] == (y_container >> 8),
        "Y little endian, sample << 6");
  check(uv_rows[0].bytes[0] == (uv_container & 0xFF) && uv_rows[0].bytes[3] == (uv_container >> 8),
        "U then V");
}

static void test_chroma_and_stores() {
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kCtrl, 3);
  Stamp stamp;
  model.frame_start(&stamp);
  RawFrame frame = flat_frame(64, 16, 1000);
  Injection injection;
  injection.chroma.push_back({0, 1, 3, 1});       // corrected in hu
  injection.chroma.push_back({0, 2, 4, 0x3 << 4});  // adjacent pair, both lanes corrected
  injection.chroma.push_back({0, 3, 5, 0x5});     // double in hu, uncorrectable
  FrameResult result = model.process(stamp, frame, injection);
  check(result.events.count[kCntChromaCorrected] == 3, "chroma corrected count");
  check(result.events.count[kCntChromaUncorrectable] == 1, "chroma uncorrectable count");
  check(result.u[3 * 32 + 5] == 512 && result.v[3 * 32 + 5] == 512, "uncorrectable chroma replaced");

  Injection pool;
  pool.pool.push_back({1, 4, 10, 1});        // corrected
  pool.pool.push_back({0, 6, 20, 0x5});      // A double: flagged
  result = model.process(stamp, frame, pool);
  check(result.events.count[kCntAlignCorrected] == 1, "pool corrected");
  check(result.events.count[kCntAlignUncorrectable] == 1, "pool uncorrectable");
  check(result.align_flag[0][6 * 64 + 20] == 1, "flagged pixel");
  check(result.events.count[kCntFeUncorrectable] == 1, "flag survives the window");
  check(result.events.count[kCntDpcReplaced] == 1, "lost pixel replaced");
  check(result.fe_level[0][6 * 64 + 20] == 1000, "replacement from neighbours");
  model.frame_passed_last_unit();
  model.frame_done();
  check(model.apb_read(reg::kErrStatus) == ((1u << 13) | (1u << 14)), "pixel causes logged");
}

static void test_front_end_and_merge() {
  // Linear LSC grid: the bilinear gain is exact, and clamps past node 16
  Model model;
  model.finish_init();
  write_frame_size(model, 128, 16);
  model.apb_write(reg::kShadowBase + 4 * 12, (1u << 31) | (4u << 8) | 2u);
  for (int c = 0; c < 4; ++c) {
    for (int j = 0; j < 17; ++j) {
      for (int i = 0; i < 17; ++i) {
        model.apb_write(reg::kTableLscBase + 4 * (289 * c + 17 * j + i), 0x400 + 8 * i + 32 * j);
      }
    }
  }
  model.apb_write(reg::kCtrl, 3);
  FrameResult result = model.run_frame(flat_frame(128, 16, 100));
  bool gain_ok = true, gained_ok = true;
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < 128; ++x) {
      uint32_t expected = 65536 + 128 * std::min(x, 64) + 128 * y;
      gain_ok &= result.lsc_gain[y * 128 + x] == expected;
      gained_ok &= result.fe_value[1][y * 128 + x] == 100 * expected;
    }
  }
  check(gain_ok, "linear grid interpolates exactly");
  check(gained_ok, "gained is level times gain");

  // Black level per phase, DPC on a hot and a cold pixel
  model.apb_write(reg::kShadowBase + 4 * 12, 0);
  model.apb_write(reg::kShadowBase + 4 * 3, 10 | (20u << 16));
  model.apb_write(reg::kShadowBase + 4 * 4, 30 | (2000u << 16));
  model.apb_write(reg::kShadowBase + 4 * 11, (1u << 31) | 100);
  model.apb_write(reg::kCtrl, 3);
  RawFrame frame = flat_frame(128, 16, 1000);
  frame.raw[0][5 * 128 + 40] = 3000;
  frame.raw[0][8 * 128 + 41] = 10;
  frame.raw[0][9 * 128 + 60] = 1100;
  result = model.run_frame(frame);
  check(result.fe_level[0][4 * 128 + 4] == 990 && result.fe_level[0][4 * 128 + 5] == 980,
        "black level phases 0 and 1");
  check(result.fe_level[0][5 * 128 + 4] == 970 && result.fe_level[0][5 * 128 + 5] == 0,
        "black level phase 2, phase 3 clipped at zero");
  check(result.fe_level[0][5 * 128 + 40] == 970 && result.fe_level[0][8 * 128 + 41] == 980,
        "hot and cold pixels replaced");
  check(result.fe_level[0][9 * 128 + 60] == 1100 - 30, "within threshold kept");
  check(result.events.count[kCntDpcReplaced] == 2, "two replaced");
  check(!result.fe_saturated[0][5 * 128 + 40], "replaced hot pixel not saturated");

  // Ghost fallback
  Model ghost;
  ghost.finish_init();
  write_frame_size(ghost, 64, 16);
  ghost.apb_write(reg::kShadowBase + 4 * 13, 0x0400 | (0x1000u << 16));
  ghost.apb_write(reg::kShadowBase + 4 * 14, 500 | (0x100u << 16));
  ghost.apb_write(reg::kCtrl, 3);
  frame = flat_frame(64, 16, 1000);
  frame.raw[1].assign(64 * 16, 400);
  frame.raw[2].assign(64 * 16, 50);
  result = ghost.run_frame(frame);
  double blend = (3596.0 * 1000 + 500.0 * 1600) / 4096;
  check(std::fabs(result.merged[0].value() - blend) <= 0.25, "blend without ghost check");
  check(result.events.count[kCntGhost] == 0, "no ghost counted when disabled");
  ghost.apb_write(reg::kShadowBase + 4 * 16, 1);
  ghost.apb_write(reg::kCtrl, 3);
  result = ghost.run_frame(frame);
  check(result.merged[0].value() == 1000, "ghost takes the reference exposure");
  check(result.events.count[kCntGhost] == 64 * 16, "every pixel counted");
  check(ghost.counter(kCntGhost) == 64 * 16, "ghost counter");
}

static void test_merge_dark_and_blend() {
  // Knee 0 and the steepest slope: exposure 0 still keeps its whole weight up to 64
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kShadowBase + 4 * 13, 0x0400 | (0x1000u << 16));
  model.apb_write(reg::kShadowBase + 4 * 14, 0 | (0xFFFFu << 16));
  model.apb_write(reg::kCtrl, 3);
  RawFrame frame = flat_frame(64, 16, 0);
  for (size_t i = 0; i < frame.raw[0].size(); ++i) frame.raw[0][i] = i % 64 == 0 ? 65 : 1 + i % 64;
  FrameResult result = model.run_frame(frame);
  for (int x = 1; x < 64; ++x) {
    check(result.merged[x] == round_wide(uint64_t(x + 1) << 14, kClassValid),
          "level " + std::to_string(x + 1) + " alone");
  }
  check(result.merged[0].value() < 64, "level 65 above the knee blends with darker exposures");

  // Blend of u20.16 values, rounded once half up
  Cfg cfg = decode_config(Model::reset_config());
  cfg.ratio[0] = 256;
  cfg.ratio[1] = 256;
  cfg.ratio[2] = 256;
  cfg.knee[0] = 64;
  cfg.slope[0] = 256;
  MergeInput in{{false, false, false}, {65, 0, 0}, {65u << 16, 0, 0}};
  in.gained[1] = (65u << 16) + 3;
  MergeDecision decision = merge_decide(cfg, {}, in);
  check(decision.weight[0] == 4095 && decision.weight[1] == 1, "one code above the knee");
  check(decision.fine[1] == ((uint64_t(65) << 16) + 3) && decision.normalized[1] == (uint64_t(65) << 14),
        "fine and normalized values");
  uint64_t blend = (uint64_t(4095) * (uint64_t(65) << 16) + (uint64_t(65) << 16) + 3 + (1u << 13)) >> 14;
  check(merge_pixel(decision) == round_wide(blend, kClassValid), "blend rounded once");
}

static void test_line_store() {
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kCtrl, 3);
  Stamp stamp;
  model.frame_start(&stamp);
  RawFrame frame = flat_frame(64, 16, 1000);

  Injection injection;
  injection.sdn_store = {
      {0, 5, 10, 1u << 0, 0},    // head, corrected
      {0, 5, 20, 1u << 1, 0},    // mantissa, concealed
      {0, 5, 2, 1u << 1, 0},     // word 0, first seen and counted by row 7
      {0, 15, 30, 1u << 3, 0},   // last row, read by the two generated rows
      {0, 8, 38, 1u << 5, 0},    // three in a row, the middle one invalid
      {0, 8, 40, 1u << 5, 0},
      {0, 8, 42, 1u << 5, 0},
      {0, 10, 50, 1u << 7, 13},  // seen from row 13 on, counted there
  };
  injection.dms_store = injection.sdn_store;
  FrameResult result = model.process(stamp, frame, injection);

  for (int first : {kCntSdnCorrected, kCntDmsCorrected}) {
    check(result.events.count[first] == 1, "corrected once");
    check(result.events.count[first + 1] == 6, "concealed once each, word 0 and the late flip included");
    check(result.events.count[first + 2] == 1, "invalid once");
  }
  check(result.sdn[5 * 64 + 10] == result.merged[5 * 64 + 10], "corrected head");
  check(result.sdn[5 * 64 + 20].cls == kClassConcealed &&
            result.sdn[5 * 64 + 20].lin() == result.merged[5 * 64 + 20].lin(),
        "concealed from equal neighbours");
  check(result.sdn[8 * 64 + 40] == (Sample{kClassInvalid, 0, 0}), "no good neighbour");
  check(result.sdn[8 * 64 + 38].cls == kClassConcealed, "one good neighbour");
  check(result.demosaic[8 * 64 + 40].g < (1000u << 6), "invalid zero enters the demosaic");

  // Mean of two different neighbours, rounded by the bypassed denoiser
  frame.raw[0][3 * 64 + 8] = 1001;
  frame.raw[0][3 * 64 + 12] = 1003;
  Injection single;
  single.sdn_store = {{0, 3, 10, 1u << 9, 0}};
  result = model.process(stamp, frame, single);
  Sample left = result.merged[3 * 64 + 8], right = result.merged[3 * 64 + 12];
  Sample expected = round_wide((left.wide() + right.wide()) >> 1, kClassConcealed);
  check(result.sdn[3 * 64 + 10] == expected, "concealed mean of two neighbours");
  model.frame_passed_last_unit();
  model.frame_done();
}

// The store alone: taps in W, reads placed by RAM reads, one count per pixel
static void test_line_store_taps() {
  const int width = 16, height = 12;
  Plane<Sample> input(width, height);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) input.at(y, x) = Sample{kClassValid, 6, uint16_t(100 + 7 * x + y)};
  }
  input.at(2, 4) = Sample{kClassSaturated, 6, 1};
  input.at(2, 8) = Sample{kClassValid, 6, 4};
  Sample a = input.at(2, 4), b = input.at(2, 8);

  check(store_seen_from(3, 5, 0) == 4 && store_seen_from(3, 5, 2) == 6, "word 1 is read from the row below");
  check(store_seen_from(3, 0, 0) == 5 && store_seen_from(3, 3, 1) == 6, "word 0 is read from the RAM two rows below");

  // Mean of W that is not a sample, L of that W, classes of the neighbours dropped
  Events events;
  StoreView view = line_store(input, {{0, 2, 6, 1u << 1, 0, 0}}, events, kCntSdnCorrected);
  Tap mean = view.at(3, 2, 6);
  check(mean.cls == kClassConcealed && mean.wide == (a.wide() + b.wide()) >> 1, "mean in W");
  check(mean.wide % (uint64_t(1) << 13) != 0 && round_wide(mean.wide, kClassConcealed).wide() != mean.wide,
        "mean is not a sample and is not rounded");
  check(mean.lin() == uint32_t((mean.wide + 128) >> 8), "L of the mean");
  check(events.count[kCntSdnConcealed] == 1 && events.count[kCntSdnCorrected] == 0, "one concealed count");

  // Row end: the mirrored neighbour alone, its value taken whole
  events = Events{};
  view = line_store(input, {{0, 4, width - 1, 1u << 3, 0, 0}, {0, 6, 1, 1u << 3, 0, 0}}, events,
                    kCntSdnCorrected);
  check(view.at(5, 4, width - 1) == (Tap{kClassConcealed, input.at(4, width - 3).wide()}), "right end mirrored");
  check(view.at(8, 6, 1) == (Tap{kClassConcealed, input.at(6, 3).wide()}) && view.at(7, 6, 1) == tap_of(input.at(6, 1)),
        "left end mirrored, from the second row below");
  check(events.count[kCntSdnConcealed] == 2, "both row ends counted");

  // Head first, mantissa after two more reads: counted once as each kind
  events = Events{};
  view = line_store(input, {{0, 3, 9, 1u << 2, 0, 0}, {0, 3, 9, 1u << 3, 0, 2}}, events, kCntSdnCorrected);
  check(view.at(4, 3, 9) == tap_of(input.at(3, 9)) && view.at(5, 3, 9) == tap_of(input.at(3, 9)),
        "corrected at distances 1 and 2");
  check(view.at(6, 3, 9).cls == kClassConcealed && view.at(7, 3, 9).cls == kClassConcealed,
        "concealed at distances 3 and 4");
  check(events.count[kCntSdnCorrected] == 1 && events.count[kCntSdnConcealed] == 1,
        "corrected once, then lost once");

  // Corrected and lost at the same reads, then lost again: one of each kind
  events = Events{};
  view = line_store(input, {{0, 3, 9, 1u << 2, 0, 0}, {0, 3, 9, 1u << 5, 0, 0}, {0, 3, 9, 1u << 7, 0, 1}}, events,
                    kCntSdnCorrected);
  check(view.at(4, 3, 9).cls == kClassConcealed, "a corrected head with a failing mantissa is lost");
  check(events.count[kCntSdnCorrected] == 0 && events.count[kCntSdnConcealed] == 1,
        "a read that finds the pixel not good counts it as lost only");

  // Lost first, then corrected: one of each kind
  events = Events{};
  view = line_store(input, {{0, 3, 9, 1u << 1, 0, 0}, {0, 3, 9, 1u << 1, 0, 2}, {0, 3, 9, 1u << 0, 0, 2}}, events,
                    kCntSdnCorrected);
  check(view.at(6, 3, 9) == tap_of(input.at(3, 9)), "a second mantissa flip cancels the first");
  check(events.count[kCntSdnConcealed] == 1 && events.count[kCntSdnCorrected] == 1,
        "lost at distance 1, corrected at distance 3");

  // Invalid at one read, concealed at a later one: lost once, as first found
  events = Events{};
  view = line_store(input,
                    {{0, 9, 6, 1u << 1, 0, 0}, {0, 9, 8, 1u << 1, 0, 0}, {0, 9, 10, 1u << 1, 0, 0},
                     {0, 9, 10, 1u << 1, 0, 2}},
                    events, kCntSdnCorrected);
  check(view.at(10, 9, 8).cls == kClassInvalid && view.at(11, 9, 8).cls == kClassInvalid &&
            view.at(12, 9, 8).cls == kClassConcealed,
        "invalid while both neighbours fail, concealed once the right one is readable");
  check(events.count[kCntSdnInvalid] == 1 && events.count[kCntSdnConcealed] == 2,
        "the middle pixel counts as invalid only");

  // Serving neighbours: a stored invalid pixel never serves, a saturated or concealed one does
  Plane<Sample> classes = input;
  classes.at(5, 4) = Sample{kClassInvalid, 0, 0};
  classes.at(5, 8) = Sample{kClassConcealed, 5, 300};
  classes.at(5, 12) = Sample{kClassInvalid, 0, 0};
  classes.at(5, 14) = Sample{kClassSaturated, 7, 2047};
  events = Events{};
  view = line_store(classes, {{0, 5, 6, 1u << 1, 0, 0}, {0, 5, 10, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(6, 5, 6) == (Tap{kClassConcealed, classes.at(5, 8).wide()}), "invalid left neighbour does not serve");
  check(view.at(6, 5, 10) == (Tap{kClassConcealed, classes.at(5, 8).wide()}), "concealed neighbour serves");
  check(events.count[kCntDmsConcealed] == 2 && events.count[kCntDmsInvalid] == 0, "two concealed");
  events = Events{};
  view = line_store(classes, {{0, 5, 10, 1u << 1, 0, 0}, {0, 5, 8, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(6, 5, 10) == (Tap{kClassInvalid, 0}), "no serving neighbour beside a stored invalid one");
  check(view.at(6, 5, 8) == (Tap{kClassConcealed, classes.at(5, 6).wide()}), "valid on the left, failing on the right");
  check(events.count[kCntDmsInvalid] == 1 && events.count[kCntDmsConcealed] == 1, "one invalid, one concealed");
  events = Events{};
  view = line_store(classes, {{0, 5, 12, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(6, 5, 12) == (Tap{kClassConcealed, (classes.at(5, 10).wide() + classes.at(5, 14).wide()) >> 1}),
        "a stored invalid pixel that fails is concealed from its neighbours");
  view = line_store(classes, {{0, 5, 12, 1u << 0, 0, 0}, {0, 5, 10, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(6, 5, 10) == (Tap{kClassConcealed, classes.at(5, 8).wide()}),
        "a stored invalid pixel with a corrected head still does not serve");
  view = line_store(classes, {{0, 5, 15, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(6, 5, 15) == (Tap{kClassConcealed, classes.at(5, 13).wide()}), "row end, mirrored");
  view = line_store(classes, {{0, 5, 13, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(6, 5, 13) == (Tap{kClassConcealed, (classes.at(5, 11).wide() + classes.at(5, 15).wide()) >> 1}),
        "mean of two valid neighbours");
  // Word 0 of the row above comes from the flop copy, so the second row below reads it
  view = line_store(classes, {{0, 5, 2, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(7, 5, 2) == (Tap{kClassConcealed, classes.at(5, 0).wide()}), "left valid, right invalid");
  classes.at(6, 4) = Sample{kClassSaturated, 7, 2047};
  view = line_store(classes, {{0, 6, 6, 1u << 1, 0, 0}}, events, kCntDmsCorrected);
  check(view.at(7, 6, 6) == (Tap{kClassConcealed, (classes.at(6, 4).wide() + classes.at(6, 8).wide()) >> 1}),
        "saturated neighbour serves with its clipped value");

  // A flip after the first read counts at the second
  events = Events{};
  view = line_store(input, {{0, 3, 9, 1u << 1, 0, 1}}, events, kCntSdnCorrected);
  check(view.at(4, 3, 9) == tap_of(input.at(3, 9)) && view.at(5, 3, 9).cls == kClassConcealed,
        "clean at distance 1, concealed from distance 2");
  check(events.count[kCntSdnConcealed] == 1, "counted at distance 2");

  // Two rows: the last row of a frame is read once, by the flushed row
  events = Events{};
  view = line_store(input, {{0, height - 1, 5, 1u << 0, 0, 0}, {0, height - 1, 9, 1u << 0, 0, 1}}, events,
                    kCntTnrCorrected, 2);
  check(events.count[kCntTnrCorrected] == 1, "a flip after the last read of a row is not counted");
  check(view.at(height, height - 1, 5) == tap_of(input.at(height - 1, 5)), "corrected in the flushed row");

  // Neighbours both bad
  events = Events{};
  view = line_store(input, {{0, 7, 6, 1u << 1, 0, 0}, {0, 7, 8, 1u << 1, 0, 0}, {0, 7, 10, 1u << 1, 0, 0}}, events,
                    kCntDmsCorrected);
  check(view.at(8, 7, 8) == (Tap{kClassInvalid, 0}) && view.at(8, 7, 8).lin() == 0, "invalid with W = 0");
  check(view.at(8, 7, 6) == (Tap{kClassConcealed, input.at(7, 4).wide()}), "one good neighbour");
  check(events.count[kCntDmsInvalid] == 1 && events.count[kCntDmsConcealed] == 2, "one invalid, two concealed");
}

static void test_random_configurations() {
  std::mt19937 random(11);
  auto pick = [&](uint32_t limit) { return uint32_t(random() % limit); };
  for (int trial = 0; trial < 40; ++trial) {
    int width = 64 + 16 * pick(5), height = 16 + 2 * pick(9);
    Model model;
    model.finish_init();
    write_frame_size(model, width, height);
    uint32_t word[38];
    for (int i = 1; i < 38; ++i) word[i] = random();
    word[1] = (pick(4) << 16);
    word[9] |= 0x0F000F00;
    word[10] |= 0xF00;
    word[13] = (0x100 + pick(0x1000)) | ((0x100 + pick(0x4000)) << 16);
    for (int i = 1; i < 38; ++i) model.apb_write(reg::kShadowBase + 4 * i, word[i]);
    for (int i = 0; i < 1156; ++i) model.apb_write(reg::kTableLscBase + 4 * i, 0x300 + pick(0x200));
    for (int i = 0; i < 16; ++i) model.apb_write(reg::kTableSdnBase + 4 * i, pick(200));
    model.apb_write(reg::kCtrl, 3);

    RawFrame frame;
    frame.width = width;
    frame.height = height;
    for (auto& plane : frame.raw) {
      plane.resize(size_t(width) * height);
      for (auto& code : plane) code = pick(4096);
    }
    FrameResult result = model.run_frame(frame);
    DoubleResult reference = model.run_double(frame);

    bool ok = true;
    for (size_t i = 0; i < result.merged.size(); ++i) {
      ok &= result.merged[i].lin() <= kLinMax && result.merged[i].cls <= kClassSaturated;
      ok &= result.sdn[i].cls == result.merged[i].cls;
      ok &= result.display[i].r <= 4095 && result.display[i].g <= 4095 && result.display[i].b <= 4095;
      ok &= result.ccm[i].r <= kLinMax && result.demosaic[i].b <= kLinMax;
      ok &= result.y[i] <= 1023 && std::isfinite(reference.y[i]);
      ok &= reference.merged[i] >= 0 && reference.merged[i] <= 4095.0 * 256;
    }
    for (size_t i = 0; i < result.u.size(); ++i) ok &= result.u[i] <= 1023 && result.v[i] <= 1023;
    check(ok, "ranges in trial " + std::to_string(trial));
    check(result.u.size() == size_t(width / 2) * (height / 2), "chroma size");
    check(result.events.count[kCntSdnConcealed] == 0 && result.events.count[kCntAlignCorrected] == 0,
          "fault-free frame has no store events");
    check(result.y_rows().size() == size_t(height) && result.uv_rows().size() == size_t(height / 2),
          "row lists");
  }
}

// REGISTERS
static void test_registers() {
  Model model;
  check(model.apb_read(reg::kId) == 0xDA150002, "ID");
  check(model.apb_read(reg::kStatus) == 0x1, "STATUS reset");
  check(model.apb_read(reg::kIrqEnable) == 0x1FFF, "IRQ_ENABLE reset");
  check(model.apb_read(reg::kWatchdog) == 0x02000000 && model.apb_read(reg::kAbortLimit) == 0x10000 &&
            model.apb_read(reg::kBusTimeout) == 4096,
        "WATCHDOG, ABORT_LIMIT and BUS_TIMEOUT reset");
  check(model.apb_read(reg::kShadowBase) == (3840 | (2160u << 16)), "FRAME_SIZE reset");
  check(model.apb_read(reg::kShadowBase + 4 * 26) == 0x16E306CE, "YUV_0 reset");
  check(model.apb_read(reg::kShadowBase + 4 * 12) == 0, "LSC reset");
  uint32_t expected_reset[38] = {3840 | (2160u << 16), 0, 0, 0, 0, 0, 0, 0, 0,
                                 4095 | (4095u << 16), 4095, 0, 0, 0x01000100, 4095, 4095,
                                 0, 0, 0x1000, 0, 0x1000, 0, 0x1000, 0, 0, 0,
                                 0x16E306CE, 0xFC55024F, 0x1000F3AB, 0xF1781000, 0x0000FE88,
                                 0x02000000, 0x200, 0, 0, 0, 0, 7680 | (7680u << 16)};
  for (int i = 0; i < 38; ++i) {
    check(model.apb_read(reg::kShadowBase + 4 * i) == expected_reset[i],
          "shadow word " + std::to_string(i) + " reset");
  }
  check(model.apb_read(reg::kShadowBase + 4 * 31) == 0x02000000, "YUV_OFF_0 reset");
  check(model.apb_read(reg::kShadowBase + 4 * 37) == (7680 | (7680u << 16)), "STRIDE reset");
  check(model.apb_read(0x0200) == 0 && model.apb_write(0x0200, 5), "unlisted address");
  model.finish_init();
  check(model.apb_read(reg::kStatus) == 0x5, "init done");

  // Reserved bits read zero
  model.apb_write(reg::kShadowBase + 4 * 16, 0xFFFFFFFF);
  check(model.apb_read(reg::kShadowBase + 4 * 16) == 1, "MERGE_CTRL reserved bits");
  model.apb_write(reg::kTableLscBase + 4 * 7, 0xFFFF);
  check(model.apb_read(reg::kTableLscBase + 4 * 7) == 0xFFF, "LSC entry width");
  check(model.apb_read(reg::kTableLscBase + 4 * 1156) == 0, "past the LSC table");

  // Enable, frames before any commit run on reset values
  model.apb_write(reg::kCtrl, 1);
  Stamp stamp;
  check(model.frame_start(&stamp), "accepted");
  check(stamp.ctx == 0 && stamp.no_history && stamp.bank[0] == 0, "first frame stamp");
  check(model.apb_read(reg::kStatus) == (0x4 | (1u << 4)), "one in flight, not idle");
  model.frame_passed_last_unit();
  model.frame_done();

  // Commit with LSC and TONE written
  check(model.apb_write(reg::kShadowBase + 4 * 17, 1), "shadow write");
  model.apb_write(reg::kTableToneBase, 9);
  model.apb_write(reg::kCtrl, 3);
  check(model.apb_read(reg::kCtrl) == 3 && model.busy(), "commit pending, busy");
  check(!model.apb_write(reg::kShadowBase + 4 * 17, 0), "shadow refused while busy");
  check(!model.apb_write(reg::kTableToneBase + 4, 1), "table refused while busy");
  check(model.apb_read(reg::kShadowBase + 4 * 17) == 1, "refused write changed nothing");
  model.frame_start(&stamp);
  check(stamp.ctx == 1 && !stamp.no_history, "second frame context 1");
  check(stamp.bank[kTableLsc] == 1 && stamp.bank[kTableTone] == 1 && stamp.bank[kTableGhost] == 0 &&
            stamp.bank[kTableSdn] == 0,
        "only written tables switch");
  check(model.context(1).word[17] == 1 && model.context(0).word[17] == 0, "context filled");
  check(model.apb_read(reg::kCtrl) == 1 && model.busy(), "request taken, still busy");
  check(model.apb_read(reg::kTableToneBase) == 0, "shadow is the old bank");
  check(model.apb_read(reg::kTableLscBase + 4 * 7) == 0x400, "old LSC bank readable");
  model.frame_passed_last_unit();
  check(!model.busy(), "busy clears when the frame passes the last unit");
  model.frame_done();

  // Without commit the context is copied and banks stay
  model.frame_start(&stamp);
  check(stamp.ctx == 0 && stamp.bank[kTableLsc] == 1, "copy of the previous context");
  check(model.context(0).word[17] == 1, "copied SDN_CTRL");
  model.frame_done();

  // Second commit while pending has no effect, FRAME_SIZE change sets no_history
  write_frame_size(model, 128, 32);
  model.apb_write(reg::kCtrl, 3);
  model.apb_write(reg::kCtrl, 3);
  model.frame_start(&stamp);
  check(stamp.no_history, "FRAME_SIZE change sets no_history");
  check(!((model.apb_read(reg::kCtrl) >> 1) & 1), "one request taken");
  model.frame_start(&stamp);
  check(!stamp.no_history, "next frame has history");
  check(((model.apb_read(reg::kStatus) >> 4) & 3) == 2, "two in flight");

  // Counters
  check(model.counter(kCntFrameStart) == 5 && model.counter(kCntFrameDone) == 3, "frame counters");
  model.apb_write(reg::kCounterBase + 4 * kCntFrameDone, 0);
  check(model.apb_read(reg::kCounterBase + 4 * kCntFrameDone) == 0, "counter cleared");

  // Fault with two frames in flight, a start during the abort
  model.fault(kCauseLineOrder, 2, 17);
  check(model.apb_read(reg::kErrStatus) == 0x2, "cause bit");
  check(model.apb_read(reg::kErrCause) == ((1u << 31) | (2u << 8) | 1), "first fault cause");
  check(model.apb_read(reg::kErrFrame) == 5 && model.apb_read(reg::kErrLine) == 17, "frame, line");
  check(model.irq(), "irq on enabled cause");
  check(model.apb_read(reg::kStatus) & 0x8, "aborting");
  model.fault(kCauseBeatGap, 0, 3);
  check(model.apb_read(reg::kErrCause) == ((1u << 31) | (2u << 8) | 1), "log keeps first");
  check(!model.frame_start(&stamp), "start during abort dropped");
  check(model.counter(kCntFrameStart) == 6, "dropped start counted");
  model.abort_complete();
  check(model.counter(kCntFrameAbort) == 3, "two in flight and one dropped aborted");
  check(model.apb_read(reg::kStatus) == (0x5 | reg::kStatusResultsValid), "idle after abort");
  model.frame_start(&stamp);
  check(stamp.no_history, "first frame after abort has no history");
  model.frame_done();

  // ERR_STATUS clear rearms the log
  model.apb_write(reg::kErrStatus, 0x2);
  check(model.apb_read(reg::kErrCause) >> 31, "one fatal bit left, log kept");
  model.apb_write(reg::kErrStatus, 1u << kCauseBeatGap);
  check(!(model.apb_read(reg::kErrCause) >> 31) && !model.irq(), "log rearmed");

  // Commit taken by an aborted frame, busy clears with the abort
  model.apb_write(reg::kCtrl, 3);
  model.frame_start(&stamp);
  check(model.busy(), "busy while the frame runs");
  model.fault(kCauseOutWrite);
  model.apb_write(reg::kCtrl, 3);
  model.abort_complete();
  check(model.busy(), "abort keeps busy while a request is pending");
  model.frame_start(&stamp);
  model.frame_passed_last_unit();
  check(!model.busy(), "busy clears");
  model.frame_done();

  // Enable cleared: abort without cause, start while disabled not counted
  uint32_t starts = model.counter(kCntFrameStart);
  uint32_t aborts_before = 0;
  uint32_t errors = model.apb_read(reg::kErrStatus);
  model.frame_start(&stamp);
  model.apb_write(reg::kCtrl, 0);
  check(model.aborting() && model.apb_read(reg::kErrStatus) == errors, "disable aborts, no cause");
  check(!model.frame_start(&stamp) && model.counter(kCntFrameStart) == starts + 1,
        "start during a stop not counted");
  model.apb_write(reg::kCtrl, 1);
  check(!model.enabled(), "enable during abort waits");
  check(!model.frame_start(&stamp) && model.counter(kCntFrameStart) == starts + 2,
        "start during the abort counted once enable is set again");
  aborts_before = model.counter(kCntFrameAbort);
  model.abort_complete();
  check(model.counter(kCntFrameAbort) == aborts_before + 2, "in flight and dropped aborted");
  check(model.enabled(), "enable after the abort");
  model.apb_write(reg::kCtrl, 0);
  model.abort_complete();
  check(!model.frame_start(&stamp) && model.counter(kCntFrameStart) == starts + 2,
        "disabled start ignored");

  // Frame-start beat with a fault
  model.apb_write(reg::kCtrl, 1);
  model.frame_start_fault(kCauseFrameStart, 0, 0);
  check(model.counter(kCntFrameStart) == starts + 3 && model.aborting(), "faulty start counted");
  uint32_t aborts = model.counter(kCntFrameAbort);
  model.abort_complete();
  check(model.counter(kCntFrameAbort) == aborts + 1, "faulty start aborts");

  // Enable before init takes effect at init
  Model early;
  early.apb_write(reg::kCtrl, 1);
  check(!early.frame_start(), "not enabled before init");
  early.finish_init();
  check(early.frame_start(), "enabled at init");
}

// ACCURACY AND SPEED
static void test_accuracy_and_speed() {
  const int width = 3840, height = 64;
  Model model;
  model.finish_init();
  write_frame_size(model, width, height);
  model.apb_write(reg::kShadowBase + 4 * 13, 0x0400 | (0x1000u << 16));  // 4x and 16x
  model.apb_write(reg::kShadowBase + 4 * 14, 3000 | (0x0040u << 16));
  model.apb_write(reg::kShadowBase + 4 * 15, 3000 | (0x0040u << 16));
  model.apb_write(reg::kShadowBase + 4 * 12, 0x80000707);                // cells of 128
  model.apb_write(reg::kShadowBase + 4 * 17, 1);
  model.apb_write(reg::kShadowBase + 4 * 25, 1);
  for (int i = 0; i < 1156; ++i) {
    model.apb_write(reg::kTableLscBase + 4 * i, 0x400 + (i * 37) % 200);
  }
  for (int i = 0; i < 16; ++i) model.apb_write(reg::kTableSdnBase + 4 * i, 64);
  model.apb_write(reg::kCtrl, 3);

  RawFrame frame;
  frame.width = width;
  frame.height = height;
  std::mt19937 random(5);
  for (auto& plane : frame.raw) plane.resize(size_t(width) * height);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      double scene = 2.0 + 60000.0 * std::pow((x + 1.0) / width, 3.0) * (1 + 0.3 * std::sin(y));
      const double ratio[3] = {1, 4, 16};
      for (int e = 0; e < 3; ++e) {
        double code = scene / ratio[e] + (random() % 5) - 2.0;
        frame.raw[e][y * width + x] = uint16_t(std::clamp(code, 0.0, 4095.0));
      }
    }
  }

  auto start = std::chrono::steady_clock::now();
  FrameResult result = model.run_frame(frame);
  double fixed_seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  start = std::chrono::steady_clock::now();
  DoubleResult reference = model.run_double(frame);
  double double_seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  RedStats stats = merge_accuracy(reference, result);
  std::vector<double> measured(result.merged.size());
  std::vector<uint8_t> above8(measured.size()), above32(measured.size());
  for (size_t i = 0; i < measured.size(); ++i) {
    measured[i] = result.merged[i].value();
    above8[i] = !reference.saturated[i] && reference.merged[i] >= 8;
    above32[i] = !reference.saturated[i] && reference.merged[i] >= 32;
  }
  RedStats stats8 = red(reference.merged, measured, above8);
  RedStats stats32 = red(reference.merged, measured, above32);
  double psnr_y = psnr10(reference.y, result.y);
  double psnr_u = psnr10(reference.u, result.u);
  double psnr_v = psnr10(reference.v, result.v);
  std::printf("     3840x64: fixed %.3f s, double %.3f s\n", fixed_seconds, double_seconds);
  std::printf("     merged MRED %.4f %%, MaxRED %.4f %% over %ld pixels (%ld zero)\n", stats.mred,
              stats.max_red, stats.count, stats.zero_ref);
  std::printf("     from 8: MRED %.4f %%, MaxRED %.4f %%; from 32: MRED %.4f %%, MaxRED %.4f %%\n",
              stats8.mred, stats8.max_red, stats32.mred, stats32.max_red);
  std::printf("     PSNR Y %.2f dB, U %.2f dB, V %.2f dB\n", psnr_y, psnr_u, psnr_v);

  check(fixed_seconds < 1.0, "fixed model under a second");
  check(stats.count > width * height / 2, "most pixels unsaturated");
  check(stats.mred <= 0.05, "MRED target");
  check(stats32.max_red <= 0.1, "MaxRED target from 32 up");
  check(psnr_y >= 48 && psnr_u >= 48 && psnr_v >= 48, "PSNR target");
}

// TEMPORAL DENOISE AND REFERENCE FRAMES
namespace {

Model temporal_model(int width, int height, uint32_t tnr_ctrl) {
  Model model;
  model.finish_init();
  write_frame_size(model, width, height);
  model.apb_write(reg::kShadowBase + 4 * 38, tnr_ctrl);
  model.apb_write(reg::kShadowBase + 4 * 42, 0x100000);
  model.apb_write(reg::kShadowBase + 4 * 44, 4 * width);
  model.apb_write(reg::kCtrl, 3);
  return model;
}

FrameResult temporal_frame(Model& model, const RawFrame& frame, const Injection& injection = {}) {
  Stamp stamp;
  if (!model.frame_start(&stamp)) return FrameResult{};
  FrameResult result = model.process(stamp, frame, injection);
  model.frame_passed_last_unit();
  model.frame_done();
  return result;
}

}  // namespace

static void test_temporal() {
  // Registers of the temporal path
  Model fresh;
  check(fresh.apb_read(reg::kShadowBase + 4 * 38) == 0x400, "TNR_CTRL reset");
  check(fresh.apb_read(reg::kShadowBase + 4 * 39) == (32 | (0x0800u << 16)), "TNR_RAMP reset");
  check(fresh.apb_read(reg::kShadowBase + 4 * 44) == 15360, "REF_STRIDE reset");
  fresh.finish_init();
  const std::vector<uint16_t>& noise = fresh.table_bank(1).noise;
  check(noise.size() == 32 && noise[0] == 4094 && noise[6] == 3974 && noise[31] == 3,
        "NOISE defaults");
  fresh.apb_write(reg::kIrqEnable, 0xFFFFFFFF);
  check(fresh.apb_read(reg::kIrqEnable) == 0x1FFFFF, "IRQ_ENABLE width");
  fresh.apb_write(reg::kShadowBase + 4 * 38, 0xFFFFFFFF);
  check(fresh.apb_read(reg::kShadowBase + 4 * 38) == 0x701, "TNR_CTRL reserved bits, HMAX in [10:8]");
  fresh.apb_write(reg::kShadowBase + 4 * 40, 0xFFFFFFFF);
  check(fresh.apb_read(reg::kShadowBase + 4 * 40) == 0xFFFFFF00, "REF_BASE_0_LO bits [7:0]");
  fresh.apb_write(reg::kShadowBase + 4 * 44, 0xFFFFFFFF);
  check(fresh.apb_read(reg::kShadowBase + 4 * 44) == 0xFF00, "REF_STRIDE bits [7:0]");

  // A still scene builds up its history frame by frame
  const int width = 64, height = 16;
  RawFrame frame = flat_frame(width, height, 1000);
  Model model = temporal_model(width, height, 0x401);
  model.apb_write(reg::kCtrl, 1 | 2);
  std::vector<FrameResult> results;
  for (int n = 0; n < 6; ++n) results.push_back(temporal_frame(model, frame));
  check(results[0].stamp.no_history && !results[0].uses_reference, "first frame without history");
  check(results[0].writes_reference && results[0].reference.size() == size_t(width) * height,
        "first frame writes its reference");
  const int expected_history[6] = {1, 2, 3, 4, 4, 4};
  const int expected_weight[6] = {0, 128, 170, 192, 204, 204};
  for (int n = 0; n < 6; ++n) {
    check(results[n].tnr_history[100] == expected_history[n],
          "history of frame " + std::to_string(n) + " is " +
              std::to_string(results[n].tnr_history[100]));
    check(results[n].tnr_weight[100] == expected_weight[n],
          "weight of frame " + std::to_string(n) + " is " +
              std::to_string(results[n].tnr_weight[100]));
    check(results[n].tnr[100] == results[n].merged[100], "a still flat scene keeps its value");
  }
  check(results[3].ref_rows().size() == size_t(height) &&
            results[3].ref_rows()[1].addr == results[3].ref_write_base + 4 * width,
        "reference rows");
  check(results[2].ref_write_base == 0 && results[3].ref_write_base == 0x100000,
        "buffers alternate");

  // A flagged word blends nothing and leaves the neighbours' motion alone
  Injection flagged;
  flagged.ref_dram.push_back({0, 1, 63, uint64_t(3) << 22, 0});
  FrameResult with_flag = temporal_frame(model, frame, flagged);
  size_t at = size_t(1) * width + 63;
  check(with_flag.tnr_weight[at] == 0 && with_flag.ref_unusable[at], "flagged word, weight zero");
  check(with_flag.tnr_history[at] == 1, "flagged word, history restarts at one");
  check(with_flag.tnr_weight[at - 1] == 204 && with_flag.tnr_weight[at + width] == 204,
        "neighbours still blend");
  check(with_flag.events.count[kCntRefFlagged] == 1, "flagged word counted once");
  check(with_flag.events.count[kCntRefFallback] == 0, "no fallback for a flagged word");

  // A single flip anywhere in the word is corrected and counted as such
  Injection corrected;
  for (int bit = 0; bit < 32; ++bit) corrected.ref_dram.push_back({0, 2 + bit / 16, 2 * (bit % 16) + 1, uint64_t(1) << bit, 0});
  FrameResult with_corrected = temporal_frame(model, frame, corrected);
  check(with_corrected.events.count[kCntRefCorrected] == 32 && with_corrected.events.count[kCntRefFlagged] == 0,
        "every single flip corrected");
  check(with_corrected.tnr_weight[2 * width + 1] == 204 && with_corrected.tnr_history[3 * width + 31] == 4,
        "corrected words blend");

  // A broken word and an error burst each make their tile fall back
  Injection broken;
  broken.ref_dram.push_back({0, 5, 20, (uint64_t(1) << 0) | (uint64_t(1) << 2), 0});
  broken.ref_read.push_back({9, 3, 2});
  FrameResult with_fallback = temporal_frame(model, frame, broken);
  check(with_fallback.events.count[kCntRefFallback] == 2, "two fallback tiles");
  check(with_fallback.events.count[kCntRefReadError] == 1, "one read error burst");
  check(with_fallback.events.count[kCntRefFlagged] == 0, "no word counted in a fallback tile");
  bool tile_clear = true;
  for (int x = 16; x < 32; ++x) tile_clear &= with_fallback.tnr_weight[5 * width + x] == 0;
  for (int x = 48; x < 64; ++x) tile_clear &= with_fallback.tnr_weight[9 * width + x] == 0;
  check(tile_clear, "fallback tiles blend nothing");
  check(with_fallback.tnr_history[5 * width + 20] == 1, "history restarts at one in a fallback tile");
  check(model.apb_read(reg::kErrStatus) & (1u << 17), "REF_READ set");

  // Cache words that the cache code cannot correct are unusable and count once, at their last read
  Injection cache;
  cache.ref_cache.push_back({0, 4, 10, 3, 0});           // every read, counted at output row 5
  cache.ref_cache.push_back({0, 6, 12, 3 << 7, 7});      // after its centre read, counted at output row 7
  cache.ref_cache.push_back({0, 8, 14, 3 << 20, 10});    // after its last read, never counted
  cache.ref_cache.push_back({0, height - 1, 30, 3, 0});  // last row, counted as the centre
  cache.ref_cache.push_back({0, 9, 50, 3, 0});           // fallback tile, not counted
  cache.ref_cache.push_back({0, 11, 40, 1 << 5, 0});     // corrected, counted nowhere
  cache.ref_read.push_back({9, 3, 3});
  FrameResult with_cache = temporal_frame(model, frame, cache);
  check(with_cache.events.count[kCntRefFlagged] == 3, "cache failures counted once each, at the last read, " +
                                                          std::to_string(with_cache.events.count[kCntRefFlagged]));
  check(with_cache.events.count[kCntRefCorrected] == 0 && with_cache.events.count[kCntRefFallback] == 1,
        "cache corrections not counted, one fallback tile");
  check(with_cache.tnr_weight[4 * width + 10] == 0 && with_cache.tnr_history[4 * width + 10] == 1 &&
            with_cache.ref_unusable[4 * width + 10],
        "cache failure, weight zero and history one");
  check(with_cache.tnr_weight[(height - 1) * width + 30] == 0, "cache failure in the last row");
  check(with_cache.tnr_weight[6 * width + 12] == 204 && with_cache.tnr_weight[8 * width + 14] == 204 &&
            with_cache.tnr_weight[11 * width + 40] == 204 && with_cache.tnr_weight[7 * width + 12] == 204,
        "words that fail only off the centre, or are corrected, still blend");

  // A disabled frame writes no reference and restarts every history at one
  Model disabled = temporal_model(width, height, 0x400);
  FrameResult off = temporal_frame(disabled, frame);
  check(!off.writes_reference && off.tnr_history[100] == 1 && off.tnr_weight[100] == 0, "enable clear, history one");

  // HMAX 0 passes every pixel with history 0, HMAX 7 saturates at 7/8
  for (uint32_t hmax : {0u, 7u}) {
    Model limited = temporal_model(width, height, 1 | (hmax << 8));
    FrameResult last;
    for (int n = 0; n < 10; ++n) last = temporal_frame(limited, frame);
    check(last.tnr_history[100] == int(hmax) && last.tnr_weight[100] == (hmax ? 224 : 0),
          "HMAX " + std::to_string(hmax) + ": history " + std::to_string(last.tnr_history[100]) + ", weight " +
              std::to_string(last.tnr_weight[100]));
  }

  // A write error leaves the next frame without the reference
  FrameResult before_error = temporal_frame(model, frame);
  model.ref_write_error(before_error.stamp);
  FrameResult after_error = temporal_frame(model, frame);
  check(!after_error.uses_reference, "no reference after a write error");
  check(model.counter(kCntRefWriteError) == 1 && (model.apb_read(reg::kErrStatus) & (1u << 17)),
        "write error counted");
  check(temporal_frame(model, frame).uses_reference, "reference used again");

  // A commit of a new reference base starts without history
  model.apb_write(reg::kShadowBase + 4 * 40, 0x200000);
  model.apb_write(reg::kCtrl, 3);
  FrameResult moved = temporal_frame(model, frame);
  check(moved.stamp.no_history && !moved.uses_reference, "base change, no history");
  FrameResult same = temporal_frame(model, frame);
  check(!same.stamp.no_history && same.uses_reference, "history again");

  // Double blend follows the fixed weights on a moving scene
  Model moving = temporal_model(width, height, 0x401);
  moving.apb_write(reg::kCtrl, 3);
  double worst = 0;
  for (int n = 0; n < 5; ++n) {
    RawFrame step = flat_frame(width, height, 0);
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        uint16_t level = uint16_t(800 + 40 * ((x + 2 * n) % 7) + 3 * y);
        for (auto& plane : step.raw) plane[size_t(y) * width + x] = level;
      }
    }
    FrameResult fixed = temporal_frame(moving, step);
    DoubleResult precise = moving.run_double(fixed, step);
    for (size_t i = 0; i < fixed.tnr.size(); ++i) {
      worst = std::max(worst, std::fabs(fixed.tnr[i].value() - precise.tnr[i]) /
                                  std::max(precise.tnr[i], 1.0));
    }
  }
  check(worst < 0.002, "double blend within rounding, worst " + std::to_string(worst));
}

// SIGNATURES
static void test_signatures() {
  const char* text = "123456789";
  check(crc32_ieee(reinterpret_cast<const uint8_t*>(text), 9) == 0xCBF43926u,
        "CRC-32 check value");
  uint32_t split = crc32_ieee(reinterpret_cast<const uint8_t*>(text), 4);
  split = crc32_ieee(reinterpret_cast<const uint8_t*>(text) + 4, 5, split);
  check(split == 0xCBF43926u, "CRC-32 continued over two parts");
  check(crc32_ieee(nullptr, 0) == 0, "CRC-32 of nothing");

  // The planes of a frame in address order, rows without the padding
  Model model;
  model.finish_init();
  model.apb_write(reg::kShadowBase, 64 | (16u << 16));
  model.apb_write(reg::kShadowBase + 4 * kCwStride, 256 | (192u << 16));
  model.apb_write(reg::kCtrl, 3);
  RawFrame frame = flat_frame(64, 16, 0);
  for (size_t i = 0; i < frame.raw[0].size(); ++i) frame.raw[0][i] = uint16_t((i * 37) % 4096);
  FrameResult result = model.run_frame(frame);
  std::vector<uint8_t> bytes;
  for (const ByteRow& row : result.y_rows()) bytes.insert(bytes.end(), row.bytes.begin(), row.bytes.end());
  check(bytes.size() == 64 * 16 * 2, "Y bytes");
  check(result.crc_y == crc32_ieee(bytes.data(), bytes.size()), "Y plane CRC");
  bytes.clear();
  for (const ByteRow& row : result.uv_rows()) bytes.insert(bytes.end(), row.bytes.begin(), row.bytes.end());
  check(result.crc_uv == crc32_ieee(bytes.data(), bytes.size()), "UV plane CRC");
  check(model.apb_read(reg::kCrcY) == result.crc_y && model.apb_read(reg::kCrcUv) == result.crc_uv,
        "CRC registers after frame done");
  check(model.apb_read(reg::kResultFrame) == 0 &&
            (model.apb_read(reg::kStatus) & reg::kStatusResultsValid),
        "RESULT_FRAME and results_valid");
  model.run_frame(frame);
  check(model.apb_read(reg::kResultFrame) == 1, "RESULT_FRAME counts accepted starts");

  // An aborted frame changes nothing
  uint32_t crc_before = model.apb_read(reg::kCrcY);
  Stamp stamp;
  model.frame_start(&stamp);
  for (auto& plane : frame.raw) plane.assign(plane.size(), 2000);
  model.process(stamp, frame);
  model.fault(kCauseLineLength, 0, 3);
  model.abort_complete();
  check(model.apb_read(reg::kCrcY) == crc_before && model.apb_read(reg::kResultFrame) == 1,
        "aborted frame leaves the results");
}

// STATISTICS
static void test_statistics() {
  // Reciprocal table ends and the gain at edge values
  check(zone_rcp(0) == 32768 && zone_rcp(127) == 16448 && zone_rcp(64) == 21845, "RCP ends");
  for (int f = 0; f < 128; ++f) {
    double exact = 4194304.0 / (128 + f);
    check(std::fabs(zone_rcp(f) - exact) <= 0.5, "RCP rounding at " + std::to_string(f));
  }
  check(zone_gain(0, 100, 737, 64, 1024) == 1024, "Y = 0 gives gmax");
  check(zone_gain(737, 1, 737, 0, 4095) == 256, "mean at target is unity");
  check(zone_gain(1, 1, 1, 0, 4095) == 256, "Y = 1, T = 1");
  check(zone_gain(1, 65535, 4095, 0, 4095) == 4095, "largest raw clamps to gmax");
  check(zone_gain(0xFFFFFFFFu, 1, 1, 0, 4095) == 0, "largest Y with one pixel rounds to zero");
  check(zone_gain(0xFFFFFFFFu, 1, 1, 7, 4095) == 7, "gmin floor");
  check(zone_gain(65535u * 65536u, 65536, 4095, 0, 4095) == 16, "full zone at the top");
  check(zone_gain(100, 70000, 1, 0, 4095) == zone_gain(100, 65535, 1, 0, 4095), "N above 65535");
  // The table reads Y to eight significant bits, so the gain is within 1/128
  // of T * N / Y and half a step
  std::mt19937 random(5);
  int worst = 0;
  for (int n = 0; n < 200000; ++n) {
    uint32_t ysum = random() >> (random() % 32);
    uint32_t pixels = 1 + random() % 65536;
    uint32_t target = random() % 4096;
    if (!ysum) continue;
    double exact = 256.0 * target * std::min<uint32_t>(pixels, 65535) / ysum;
    if (exact > 4000) continue;
    int got = zone_gain(ysum, pixels, target, 0, 4095);
    worst += std::fabs(got - exact) > 0.5 + exact / 128;
  }
  check(!worst, "table gain near the quotient, " + std::to_string(worst) + " outside");

  // Histogram bins
  check(histogram_bin(0) == 0 && histogram_bin(31) == 15 && histogram_bin(32) == 16 &&
            histogram_bin(33) == 16 && histogram_bin(34) == 17 && histogram_bin(63) == 31 &&
            histogram_bin(64) == 32 && histogram_bin((1u << 20) - 1) == 255,
        "histogram bin edges");

  // Flat grey frame, 96 x 40 on 32 x 32 zones: a 3 x 2 grid
  Model model;
  model.finish_init();
  model.apb_write(reg::kShadowBase, 96 | (40u << 16));
  model.apb_write(reg::kShadowBase + 4 * kCwToneGrid, 0);
  model.apb_write(reg::kShadowBase + 4 * kCwStatsAwb, 1000);
  model.apb_write(reg::kCtrl, 3);
  FrameResult result = model.run_frame(flat_frame(96, 40, 500));
  const FrameStats& stats = result.stats;
  uint32_t level = result.ccm[0].g >> 6;
  check(level == 500 && result.ccm[0].r >> 6 == 500, "flat grey level");
  check(stats.hist[histogram_bin(500)] == 96 * 40, "one bin holds the frame");
  check(stats.zone(0, kZonePixels) == 1024 && stats.zone(2, kZonePixels) == 1024 &&
            stats.zone(16, kZonePixels) == 256 && stats.zone(18, kZonePixels) == 256,
        "zone pixel counts, last row short");
  check(stats.zone(3, kZonePixels) == 0 && stats.zone(32, kZonePixels) == 0 &&
            stats.zone(3, kZoneGain) == 0,
        "zones outside the grid are zero");
  check(stats.zone(0, kZoneRsum) == 500u * 1024 && stats.zone(0, kZoneAwbCount) == 1024 &&
            stats.zone(0, kZoneYsum) == 500u * 1024,
        "zone sums");
  check(stats.zone(0, kZoneGain) == zone_gain(500 * 1024, 1024, 737, 64, 1024) &&
            stats.zone(0, kZoneGain) == 377,
        "zone gain 737 / 500");
  check(stats.zone(0, 7) == 0, "word 7 zero");
  check(model.apb_read(reg::kZonesBase + 4 * (8 * 16 + kZonePixels)) == 256 &&
            model.apb_read(reg::kHistBase + 4 * histogram_bin(500)) == 96 * 40,
        "windows read the last frame");

  // AWB level at the pixel value excludes it
  model.apb_write(reg::kShadowBase + 4 * kCwStatsAwb, 500);
  model.apb_write(reg::kCtrl, 3);
  result = model.run_frame(flat_frame(96, 40, 500));
  check(result.stats.zone(0, kZoneAwbCount) == 0 && result.stats.zone(0, kZoneRsum) == 0 &&
            result.stats.zone(0, kZoneYsum) == 500u * 1024,
        "AWB level is exclusive");
}

// LOCAL TONE MAPPING
static void test_local_tone() {
  Model model;
  model.finish_init();
  model.apb_write(reg::kShadowBase, 128 | (64u << 16));
  model.apb_write(reg::kShadowBase + 4 * kCwToneGrid, 0);
  model.apb_write(reg::kShadowBase + 4 * kCwToneCtrl, 3);
  model.apb_write(reg::kCtrl, 3);

  RawFrame frame = flat_frame(128, 64, 0);
  for (int y = 0; y < 64; ++y) {
    for (int x = 0; x < 128; ++x) frame.raw[0][size_t(y) * 128 + x] = x < 64 ? 200 : 3000;
  }
  for (int e = 1; e < 3; ++e) frame.raw[e] = frame.raw[0];
  FrameResult first = model.run_frame(frame);
  check(!first.ltm_active, "first frame after reset is unity");
  bool same = first.ltm.size() == first.ccm.size();
  for (size_t i = 0; same && i < first.ltm.size(); ++i) {
    same = first.ltm[i].r == first.ccm[i].r && first.ltm[i].g == first.ccm[i].g &&
           first.ltm[i].b == first.ccm[i].b;
  }
  check(same, "unity grid leaves the values");
  FrameResult second = model.run_frame(frame);
  check(second.ltm_active, "second frame uses the gains");
  check(second.ltm_grid[0] == first.zone_gain[0] && second.ltm_grid[0] > 256, "dark zone lifted");
  check(second.ltm_grid[3] < 256, "bright zone lowered");
  Cfg cfg = decode_config(model.context(second.stamp.ctx));
  check(ltm_pixel_gain(cfg, second.ltm_grid, 0, 0) == second.ltm_grid[0], "corner takes its zone");
  check(ltm_pixel_gain(cfg, second.ltm_grid, 127, 63) == second.ltm_grid[16 + 3], "far corner");
  uint32_t mid = ltm_pixel_gain(cfg, second.ltm_grid, 32, 16);
  uint32_t expect = (second.ltm_grid[0] + second.ltm_grid[1] + 1) / 2;
  check(mid == expect, "half way between two zone centres: " + std::to_string(mid));

  // Double model against the fixed one
  DoubleResult precise_first = model.run_double(first, frame);
  DoubleResult precise = model.run_double(second, frame);
  check(std::fabs(precise_first.zone_gain[0] * 256 - first.zone_gain[0]) < 1.0, "double zone gain");
  check(psnr10(precise.y, second.y) > 48, "double Y with local gains");

  // Frame size change, grid change and TONE_CTRL[1] clear each give unity
  model.apb_write(reg::kShadowBase + 4 * kCwToneGrid, 1);
  model.apb_write(reg::kCtrl, 3);
  check(!model.run_frame(frame).ltm_active, "grid change");
  check(model.run_frame(frame).ltm_active, "same grid again");
  model.apb_write(reg::kShadowBase + 4 * kCwToneCtrl, 1);
  model.apb_write(reg::kCtrl, 3);
  check(!model.run_frame(frame).ltm_active, "local tone mapping off");
  model.apb_write(reg::kShadowBase + 4 * kCwToneCtrl, 3);
  model.apb_write(reg::kCtrl, 3);
  check(model.run_frame(frame).ltm_active, "on again with the gains of the frame before");
  Stamp stamp;
  model.frame_start(&stamp);
  model.fault(kCauseLineOrder, 0, 1);
  model.abort_complete();
  check(!model.run_frame(frame).ltm_active, "after an abort");
  model.apb_write(reg::kCtrl, 0);
  model.abort_complete();
  model.apb_write(reg::kCtrl, 1);
  check(!model.run_frame(frame).ltm_active, "after enable");
}

// TWO CAMERAS
namespace {

uint32_t window(int camera, uint32_t address) { return uint32_t(camera) * reg::kCameraWindow + address; }

void write_camera(Model& model, int camera, int word, uint32_t value) {
  model.apb_write(window(camera, reg::kShadowBase + 4 * word), value);
}

void commit_camera(Model& model, int camera) {
  model.apb_write(window(camera, reg::kCtrl), (camera == 0 ? (model.apb_read(reg::kCtrl) & 1) : 0) | 2);
}

FrameResult camera_frame(Model& model, int camera, const RawFrame& frame, Stamp* stamp = nullptr) {
  Stamp taken;
  if (!model.frame_start(camera, &taken)) return FrameResult{};
  FrameResult result = model.process(taken, frame);
  model.frame_passed_last_unit();
  model.frame_done();
  if (stamp) *stamp = taken;
  return result;
}

}  // namespace

static void test_camera_registers() {
  Model model;
  check(model.apb_read(window(1, reg::kId)) == 0 && model.apb_read(window(1, reg::kIrqEnable)) == 0,
        "ID and IRQ_ENABLE in camera 0's window only");
  check(model.apb_read(window(1, reg::kStatus)) == 0, "camera 1 STATUS has no global field");
  check(model.apb_read(window(1, reg::kWatchdog)) == 0 && model.apb_read(window(1, reg::kBusTimeout)) == 0,
        "WATCHDOG and BUS_TIMEOUT in camera 0's window only");
  check(model.apb_read(window(1, reg::kShadowBase)) == (3840 | (2160u << 16)), "camera 1 FRAME_SIZE reset");
  check(model.apb_read(window(1, reg::kTableLscBase + 4 * 7)) == 0x400, "camera 1 LSC reset");
  model.finish_init();
  check(model.apb_read(reg::kStatus) == 0x5 && model.apb_read(window(1, reg::kStatus)) == 0,
        "init done in camera 0's STATUS only");

  // Global registers written through camera 1's window change nothing
  model.apb_write(window(1, reg::kIrqEnable), 0);
  model.apb_write(window(1, reg::kWatchdog), 5);
  check(model.apb_read(reg::kIrqEnable) == 0x1FFF && model.apb_read(reg::kWatchdog) == 0x02000000,
        "global writes in camera 1's window ignored");
  model.apb_write(window(1, reg::kCtrl), 1);
  check(!model.enabled() && model.apb_read(window(1, reg::kCtrl)) == 0 && model.apb_read(reg::kCtrl) == 0,
        "enable exists in camera 0's window only");

  // Shadow sets and tables are separate
  write_camera(model, 1, kCwSdnCtrl, 1);
  model.apb_write(window(1, reg::kTableToneBase), 77);
  check(model.apb_read(window(1, reg::kShadowBase + 4 * kCwSdnCtrl)) == 1 &&
            model.apb_read(reg::kShadowBase + 4 * kCwSdnCtrl) == 0,
        "shadow write reaches its own camera");
  check(model.apb_read(window(1, reg::kTableToneBase)) == 77 && model.apb_read(reg::kTableToneBase) == 0,
        "table write reaches its own camera");

  // A commit of camera 1 is taken only by a start of camera 1
  model.apb_write(reg::kCtrl, 1);
  commit_camera(model, 1);
  check(model.apb_read(window(1, reg::kCtrl)) == 2 && model.apb_read(reg::kCtrl) == 1, "camera 1 commit pending");
  check(model.busy(1) && !model.busy(0), "busy per camera");
  check(model.apb_read(window(1, reg::kStatus)) == 2 && !(model.apb_read(reg::kStatus) & 2), "STATUS.busy per camera");
  check(!model.apb_write(window(1, reg::kShadowBase + 4 * kCwSdnCtrl), 0), "camera 1 shadow refused while busy");
  check(!model.apb_write(window(1, reg::kTableToneBase + 4), 1), "camera 1 table refused while busy");
  check(model.apb_write(reg::kShadowBase + 4 * kCwDpc, 0x80000010), "camera 0 shadow written while camera 1 is busy");
  Stamp stamp;
  check(model.frame_start(0, &stamp), "camera 0 start accepted");
  check(stamp.camera == 0 && stamp.ctx == 0 && model.context(0).word[kCwSdnCtrl] == 0 &&
            model.context(0).word[kCwDpc] == 0,
        "camera 0 start runs on camera 0's active set");
  check(model.commit_pending(1) && model.busy(1), "camera 0 start leaves camera 1's request");
  model.frame_passed_last_unit();
  model.frame_done();
  check(model.frame_start(1, &stamp), "camera 1 start accepted");
  check(stamp.camera == 1 && stamp.ctx == 1 && model.context(1).word[kCwSdnCtrl] == 1, "camera 1 takes its commit");
  check(stamp.bank[kTableTone] == 1 && stamp.bank[kTableLsc] == 0, "camera 1's written table switches");
  check(model.tables_for(stamp).tone[0] == 77, "camera 1's frame reads camera 1's bank");
  check(model.apb_read(window(1, reg::kCtrl)) == 0 && model.busy(1), "request taken, camera 1 still busy");
  model.frame_passed_last_unit();
  check(!model.busy(1), "camera 1 busy clears at the last unit");
  model.frame_done();
  check(model.frame_start(0, &stamp) && stamp.bank[kTableTone] == 0 && model.tables_for(stamp).tone[0] == 0,
        "camera 0 keeps bank 0 of its own tone table");
  check(model.context(0).word[kCwSdnCtrl] == 0, "a start without commit takes its camera's active set");
  model.frame_passed_last_unit();
  model.frame_done();

  // Commits written to both windows back to back
  write_camera(model, 0, kCwSdnCtrl, 1);
  write_camera(model, 1, kCwSdnCtrl, 0);
  commit_camera(model, 0);
  commit_camera(model, 1);
  check(model.busy(0) && model.busy(1), "both busy");
  model.frame_start(1, &stamp);
  check(model.context(stamp.ctx).word[kCwSdnCtrl] == 0 && model.commit_pending(0) && !model.commit_pending(1),
        "camera 1 takes only its own request");
  model.frame_start(0, &stamp);
  check(model.context(stamp.ctx).word[kCwSdnCtrl] == 1 && !model.commit_pending(0), "camera 0 takes its own");
  check(((model.apb_read(reg::kStatus) >> 4) & 3) == 2, "two frames of two cameras in flight");
  model.frame_passed_last_unit();
  check(!model.busy(1) && model.busy(0), "busy clears per camera, in frame order");
  model.frame_passed_last_unit();
  model.frame_done();
  model.frame_done();

  // Results and statistics per camera
  check(model.results_valid(0) && model.results_valid(1), "both cameras have results");
  check(model.apb_read(reg::kResultFrame) == 4 && model.apb_read(window(1, reg::kResultFrame)) == 3,
        "RESULT_FRAME per camera, numbered over both");
  check((model.apb_read(window(1, reg::kStatus)) & reg::kStatusResultsValid) != 0, "results_valid of camera 1");
  Model fresh;
  fresh.finish_init();
  fresh.apb_write(reg::kCtrl, 1);
  write_frame_size(fresh, 64, 16);
  commit_camera(fresh, 0);
  fresh.apb_write(window(1, reg::kShadowBase), 64 | (16u << 16));
  commit_camera(fresh, 1);
  RawFrame dark = flat_frame(64, 16, 300);
  RawFrame bright = flat_frame(64, 16, 2500);
  FrameResult first = camera_frame(fresh, 0, dark);
  check(fresh.results_valid(0) && !fresh.results_valid(1) &&
            !(fresh.apb_read(window(1, reg::kStatus)) & reg::kStatusResultsValid),
        "a frame of camera 0 leaves camera 1 without results");
  check(fresh.apb_read(reg::kCrcY) == first.crc_y && fresh.apb_read(window(1, reg::kCrcY)) == 0,
        "CRC_Y of camera 0 only");
  check(fresh.apb_read(window(1, reg::kHistBase + 4 * 100)) == 0 && fresh.apb_read(window(1, reg::kZonesBase)) == 0,
        "camera 1's statistics windows read zero before its first frame");
  FrameResult second = camera_frame(fresh, 1, bright);
  check(fresh.apb_read(reg::kCrcY) == first.crc_y && fresh.apb_read(window(1, reg::kCrcY)) == second.crc_y &&
            fresh.apb_read(window(1, reg::kCrcUv)) == second.crc_uv,
        "CRCs per camera");
  bool stats_kept = true;
  for (int bin = 0; bin < kHistBins; ++bin) {
    stats_kept &= fresh.apb_read(reg::kHistBase + 4 * bin) == first.stats.hist[bin];
    stats_kept &= fresh.apb_read(window(1, reg::kHistBase + 4 * bin)) == second.stats.hist[bin];
  }
  stats_kept &= fresh.apb_read(reg::kZonesBase + 4 * kZoneYsum) == first.stats.zone(0, kZoneYsum);
  stats_kept &= fresh.apb_read(window(1, reg::kZonesBase + 4 * kZoneYsum)) == second.stats.zone(0, kZoneYsum);
  check(stats_kept && first.stats.hist != second.stats.hist, "statistics windows per camera");

  // Error log names the camera
  Model log;
  log.finish_init();
  log.apb_write(reg::kCtrl, 1);
  log.frame_start(1, &stamp);
  log.fault(kCauseCameraIndex, 2, 5, 1);
  check(log.apb_read(reg::kErrStatus) == (1u << 3) && log.irq(), "CAMERA_INDEX is cause 3, fatal, enabled");
  check(log.apb_read(reg::kErrCause) == ((1u << 31) | (1u << 16) | (2u << 8) | 3), "ERR_CAUSE with camera 1");
  check(log.aborting() && log.apb_read(window(1, reg::kErrCause)) == 0, "aborting, log in camera 0's window only");
  log.abort_complete();
  log.apb_write(reg::kErrStatus, 0xFFFFFFFF);
  check(!(log.apb_read(reg::kErrCause) >> 31), "log rearmed");
  log.frame_start(1, &stamp);
  log.frame_start(0, &stamp);
  log.fault(kCauseOutWrite);
  check(log.apb_read(reg::kErrCause) == ((1u << 31) | (1u << 16) | kCauseOutWrite),
        "other causes take the oldest frame's camera");
  log.abort_complete();
  log.apb_write(reg::kErrStatus, 0xFFFFFFFF);
  log.fault(kCauseOutWrite);
  check(log.apb_read(reg::kErrCause) == ((1u << 31) | kCauseOutWrite), "no frame in flight logs camera 0");
  log.abort_complete();
  log.apb_write(reg::kErrStatus, 0xFFFFFFFF);
  log.frame_start_fault(kCauseFrameStart, 0, 0, 1);
  check(log.apb_read(reg::kErrCause) == ((1u << 31) | (1u << 16) | kCauseFrameStart) &&
            log.counter(kCntFrameStart) == 4,
        "faulting start of camera 1 counted and logged");
  log.abort_complete();
  check(log.counter(kCntFrameAbort) == 4, "every frame of both cameras aborted");
}

static void test_camera_history() {
  const int width = 64, height = 16;
  Model model;
  model.finish_init();
  for (int camera = 0; camera < 2; ++camera) {
    write_camera(model, camera, kCwFrameSize, width | (uint32_t(height) << 16));
    write_camera(model, camera, kCwTnrCtrl, 0x401);
    write_camera(model, camera, kCwRefBase0Lo, 0x100000 + 0x200000 * camera);
    write_camera(model, camera, kCwRefBase1Lo, 0x180000 + 0x200000 * camera);
    write_camera(model, camera, kCwRefStride, 4 * width);
    commit_camera(model, camera);
  }
  model.apb_write(reg::kCtrl, 3);
  RawFrame dark = flat_frame(width, height, 600);
  RawFrame bright = flat_frame(width, height, 2000);

  // Buffer selects toggle per camera in the order A A B A B B
  const int order[6] = {0, 0, 1, 0, 1, 1};
  const int expected_write[6] = {0, 1, 0, 0, 1, 0};
  const bool expected_no_history[6] = {true, false, true, false, false, false};
  std::vector<FrameResult> results;
  for (int n = 0; n < 6; ++n) {
    Stamp stamp;
    results.push_back(camera_frame(model, order[n], order[n] ? bright : dark, &stamp));
    check(stamp.camera == order[n] && stamp.ctx == (n & 1), "frame " + std::to_string(n) + " camera and context");
    check(stamp.ref_write == expected_write[n] && stamp.ref_read == (expected_write[n] ^ 1),
          "frame " + std::to_string(n) + " buffer selects");
    check(stamp.no_history == expected_no_history[n], "frame " + std::to_string(n) + " no-history");
  }
  check(results[0].ref_write_base == 0x100000 && results[1].ref_write_base == 0x180000 &&
            results[1].ref_read_base == 0x100000,
        "camera 0's buffers");
  check(results[2].ref_write_base == 0x300000 && !results[2].uses_reference, "camera 1's first frame");
  check(results[3].uses_reference && results[3].ref_read_base == 0x180000 && results[3].ref_write_base == 0x100000,
        "camera 0 reads what its previous frame wrote, across camera 1's frame");
  check(results[4].uses_reference && results[4].ref_read_base == 0x300000, "camera 1 reads its own buffer");
  bool own_history = results[3].tnr[100] == results[3].merged[100] && results[3].tnr_history[100] == 3 &&
                     results[4].tnr_history[100] == 2 && results[4].tnr[100] == results[4].merged[100];
  check(own_history, "history counts per camera, values never mixed");
  check(model.reference(1, 0).written && model.reference(1, 1).written && model.ref_select(1) == 1,
        "camera 1's buffers written");

  // A write error of camera 1 leaves camera 0 alone
  model.ref_write_error(results[5].stamp);
  FrameResult a = camera_frame(model, 0, dark);
  FrameResult b = camera_frame(model, 1, bright);
  check(a.uses_reference && !b.uses_reference && !b.stamp.no_history, "write error per camera");
  check(model.apb_read(reg::kErrStatus) & (1u << kCauseRefWrite), "REF_WRITE set");
  check(camera_frame(model, 1, bright).uses_reference, "camera 1 uses its reference again after a clean write");

  // An abort leaves both cameras without history, and the selects run on
  int select0 = model.ref_select(0), select1 = model.ref_select(1);
  Stamp stamp;
  model.frame_start(0, &stamp);
  model.fault(kCauseLineLength, 0, 2, 0);
  model.abort_complete();
  check(model.ref_select(0) == (select0 ^ 1) && model.ref_select(1) == select1, "abort keeps the selects");
  FrameResult after_b = camera_frame(model, 1, bright);
  FrameResult after_a = camera_frame(model, 0, dark);
  check(after_a.stamp.no_history && after_b.stamp.no_history, "no history for both after an abort");
  check(after_a.stamp.ref_write == (select0 ^ 1) && after_b.stamp.ref_write == select1,
        "the aborted start toggled camera 0's select");
  check(camera_frame(model, 0, dark).uses_reference && camera_frame(model, 1, bright).uses_reference,
        "history again after one frame each");

  // Enable loses the history of both
  model.apb_write(reg::kCtrl, 0);
  model.abort_complete();
  model.apb_write(reg::kCtrl, 1);
  check(camera_frame(model, 1, bright).stamp.no_history && camera_frame(model, 0, dark).stamp.no_history,
        "no history for both after enable");

  // A commit compares with its own camera's active set
  write_camera(model, 1, kCwRefBase1Lo, 0x500000);
  commit_camera(model, 1);
  commit_camera(model, 0);
  FrameResult changed = camera_frame(model, 1, bright);
  FrameResult unchanged = camera_frame(model, 0, dark);
  check(changed.stamp.no_history && !unchanged.stamp.no_history && unchanged.uses_reference,
        "reference base change of camera 1 loses camera 1's history only");
  write_camera(model, 0, kCwFrameSize, 32 | (uint32_t(height) << 16));
  commit_camera(model, 0);
  check(camera_frame(model, 0, flat_frame(32, height, 600)).stamp.no_history, "size change of camera 0");
  check(!camera_frame(model, 1, bright).stamp.no_history, "camera 1 keeps its history across it");
  write_camera(model, 1, kCwTnrCtrl, 0x400);
  commit_camera(model, 1);
  check(camera_frame(model, 1, bright).stamp.no_history, "TNR enable change of camera 1");
  write_camera(model, 1, kCwTnrCtrl, 0x401);
  commit_camera(model, 1);
  check(camera_frame(model, 1, bright).stamp.no_history, "TNR enable back on");
  write_camera(model, 0, kCwFrameSize, width | (uint32_t(height) << 16));
  commit_camera(model, 0);
  camera_frame(model, 0, dark);
  write_camera(model, 0, kCwFrameSize, 32 | (uint32_t(height) << 16));
  commit_camera(model, 0);
  check(camera_frame(model, 0, flat_frame(32, height, 600)).stamp.no_history,
        "a size of camera 0 that equals an older context is still a change");
}

static void test_camera_zone_gains() {
  Model model;
  model.finish_init();
  for (int camera = 0; camera < 2; ++camera) {
    write_camera(model, camera, kCwFrameSize, 128 | (64u << 16));
    write_camera(model, camera, kCwToneGrid, 0);
    write_camera(model, camera, kCwToneCtrl, 3);
    commit_camera(model, camera);
  }
  model.apb_write(reg::kCtrl, 3);
  RawFrame split = flat_frame(128, 64, 0);
  for (int y = 0; y < 64; ++y) {
    for (int x = 0; x < 128; ++x) split.raw[0][size_t(y) * 128 + x] = x < 64 ? 200 : 3000;
  }
  for (int e = 1; e < 3; ++e) split.raw[e] = split.raw[0];
  RawFrame flat = flat_frame(128, 64, 2500);

  FrameResult a1 = camera_frame(model, 0, split);
  FrameResult b1 = camera_frame(model, 1, flat);
  check(!a1.ltm_active && !b1.ltm_active, "first frame of each camera is unity");
  FrameResult a2 = camera_frame(model, 0, split);
  check(a2.ltm_active && a2.ltm_grid[0] == a1.zone_gain[0] && a2.ltm_grid[3] == a1.zone_gain[3] &&
            a1.zone_gain[0] != b1.zone_gain[0],
        "camera 0 takes its own previous frame's gains across camera 1's frame");
  FrameResult b2 = camera_frame(model, 1, flat);
  check(b2.ltm_active && b2.ltm_grid[0] == b1.zone_gain[0], "camera 1 takes its own gains");
  FrameResult b3 = camera_frame(model, 1, flat);
  FrameResult a3 = camera_frame(model, 0, split);
  check(b3.ltm_active && a3.ltm_active && a3.ltm_grid[0] == a2.zone_gain[0], "B B A keeps camera 0's grid");

  // A grid change of camera 1 leaves camera 0's gains in use
  write_camera(model, 1, kCwToneGrid, 1);
  commit_camera(model, 1);
  check(!camera_frame(model, 1, flat).ltm_active && camera_frame(model, 0, split).ltm_active,
        "grid change per camera");
  check(camera_frame(model, 1, flat).ltm_active, "camera 1 on its new grid");

  // An abort and an enable give unity to both
  Stamp stamp;
  model.frame_start(1, &stamp);
  model.fault(kCauseLineOrder, 0, 1, 1);
  model.abort_complete();
  check(!camera_frame(model, 0, split).ltm_active && !camera_frame(model, 1, flat).ltm_active,
        "unity for both after an abort");
  model.apb_write(reg::kCtrl, 0);
  model.abort_complete();
  model.apb_write(reg::kCtrl, 1);
  check(!camera_frame(model, 1, flat).ltm_active && !camera_frame(model, 0, split).ltm_active,
        "unity for both after enable");
}

static void test_camera_abort_both() {
  const int width = 128, height = 64;
  Model model;
  model.finish_init();
  for (int camera = 0; camera < 2; ++camera) {
    write_camera(model, camera, kCwFrameSize, width | (uint32_t(height) << 16));
    write_camera(model, camera, kCwTnrCtrl, 0x401);
    write_camera(model, camera, kCwRefBase0Lo, 0x100000 + 0x200000 * camera);
    write_camera(model, camera, kCwRefBase1Lo, 0x180000 + 0x200000 * camera);
    write_camera(model, camera, kCwRefStride, 4 * width);
    write_camera(model, camera, kCwToneGrid, 0);
    write_camera(model, camera, kCwToneCtrl, 3);
    commit_camera(model, camera);
  }
  model.apb_write(reg::kCtrl, 3);
  RawFrame dark = flat_frame(width, height, 400);
  RawFrame bright = flat_frame(width, height, 2200);

  // History, gains and results on both cameras
  camera_frame(model, 0, dark);
  camera_frame(model, 1, bright);
  FrameResult last_a = camera_frame(model, 0, dark);
  FrameResult last_b = camera_frame(model, 1, bright);
  check(last_a.uses_reference && last_b.uses_reference && last_a.ltm_active && last_b.ltm_active,
        "both cameras run on history and zone gains");
  uint32_t result_a = model.apb_read(reg::kResultFrame);
  uint32_t result_b = model.apb_read(window(1, reg::kResultFrame));

  // Frames of both cameras in flight, B first, with a request taken and one pending
  write_camera(model, 1, kCwSdnCtrl, 1);
  commit_camera(model, 1);
  Stamp stamp_b, stamp_a;
  model.frame_start(1, &stamp_b);
  model.frame_start(0, &stamp_a);
  write_camera(model, 0, kCwSdnCtrl, 1);
  commit_camera(model, 0);
  check(model.busy(1) && !model.commit_pending(1) && model.commit_pending(0), "one request taken, one pending");
  int select0 = model.ref_select(0), select1 = model.ref_select(1);
  uint32_t aborts = model.counter(kCntFrameAbort);

  model.fault(kCauseWatchdog);
  check((model.apb_read(reg::kErrCause) >> 16 & 1) == 1, "log takes camera 1, the oldest frame's");
  model.ref_write_error(stamp_a);
  check(model.counter(kCntRefWriteError) == 1 && (model.apb_read(reg::kErrStatus) & (1u << kCauseRefWrite)),
        "write error during the abort counted");

  // A start during the abort is dropped and takes nothing
  check(!model.frame_start(0), "start during the abort dropped");
  check(model.ref_select(0) == select0 && model.commit_pending(0), "dropped start keeps select and request");
  check(model.busy(1), "camera 1 busy until the abort completes");
  model.abort_complete();
  check(model.counter(kCntFrameAbort) == aborts + 3, "both frames and the dropped start end in aborts");
  check(!model.busy(1) && model.busy(0) && model.commit_pending(0), "taken request ends busy, pending one stays");
  check(model.apb_read(reg::kCtrl) == 3 && model.apb_read(window(1, reg::kCtrl)) == 0, "CTRL.commit per camera");

  // Aborted frames leave both cameras' results
  check(model.apb_read(reg::kResultFrame) == result_a && model.apb_read(window(1, reg::kResultFrame)) == result_b &&
            model.apb_read(reg::kCrcY) == last_a.crc_y && model.apb_read(window(1, reg::kCrcUv)) == last_b.crc_uv,
        "RESULT_FRAME and CRCs kept");
  check(model.apb_read(reg::kHistBase + 4 * 50) == last_a.stats.hist[50] &&
            model.apb_read(window(1, reg::kZonesBase + 4 * kZoneYsum)) == last_b.stats.zone(0, kZoneYsum),
        "statistics windows kept");

  // Next frames of both start afresh, on selects that ran on
  Stamp next_a, next_b;
  FrameResult first_a = camera_frame(model, 0, dark, &next_a);
  FrameResult first_b = camera_frame(model, 1, bright, &next_b);
  check(next_a.no_history && next_b.no_history && !first_a.uses_reference && !first_b.uses_reference,
        "no history for both");
  check(!first_a.ltm_active && !first_b.ltm_active, "unity zone gains for both");
  check(next_a.ref_write == select0 && next_b.ref_write == select1, "selects toggled by the accepted starts only");
  check(model.context(next_a.ctx).word[kCwSdnCtrl] == 1 && !model.commit_pending(0),
        "camera 0's request survives for its next start");
  FrameResult second_a = camera_frame(model, 0, dark);
  FrameResult second_b = camera_frame(model, 1, bright);
  check(second_a.uses_reference && second_b.uses_reference && second_a.ref_read_base == first_a.ref_write_base,
        "write error before the abort is gone after a clean frame");
  check(second_a.ltm_active && second_b.ltm_active && second_a.ltm_grid[0] == first_a.zone_gain[0] &&
            second_b.ltm_grid[0] == first_b.zone_gain[0],
        "each camera's gains again from its own frame");
}

// REST SCRUB
namespace {

void scrub_cameras(Model& model, int width, int height, uint32_t tnr_b = 0x401) {
  for (int camera = 0; camera < 2; ++camera) {
    write_camera(model, camera, kCwFrameSize, width | (uint32_t(height) << 16));
    write_camera(model, camera, kCwTnrCtrl, camera ? tnr_b : 0x401);
    write_camera(model, camera, kCwRefBase0Lo, 0x100000 + 0x200000 * camera);
    write_camera(model, camera, kCwRefBase1Lo, 0x180000 + 0x200000 * camera);
    write_camera(model, camera, kCwRefStride, 4 * width);
    commit_camera(model, camera);
  }
  model.apb_write(reg::kCtrl, 3);
}

uint32_t scrub_read(const Model& model, int camera, ScrubCounter index) {
  return model.apb_read(window(camera, reg::kScrubBase + 4 * index));
}

}  // namespace

static void test_rest_scrub() {
  const int width = 128, height = 4;
  RawFrame frame = flat_frame(width, height, 900);

  // Sweeping frames of A A A B, B A A A and A B A B
  auto sweeps_of = [&](const std::vector<int>& order) {
    Model model;
    model.finish_init();
    scrub_cameras(model, width, height);
    std::string pattern;
    for (int camera : order) {
      camera_frame(model, camera, frame);
      pattern += model.newest_sweep() ? '1' : '0';
    }
    return pattern;
  };
  check(sweeps_of({0, 0, 0, 1}) == "0000", "A A A B sweeps nothing before B's first frame");
  check(sweeps_of({1, 0, 0, 0}) == "0011", "B A A A sweeps in the second and third A");
  check(sweeps_of({0, 1, 0, 0, 0, 1}) == "000110", "A B A A A B");
  check(sweeps_of({0, 1, 0, 1, 0, 1}) == "000000", "A B A B sweeps nothing");

  Model model;
  model.finish_init();
  scrub_cameras(model, width, height);
  camera_frame(model, 0, frame);
  camera_frame(model, 1, frame);
  camera_frame(model, 0, frame);
  int buffer = model.rest_buffer(1);
  std::vector<uint32_t> clean = model.reference(1, buffer).words;

  // A single flip is corrected, two in one mantissa stay as read
  model.land_reference_flip(1, buffer, 0, 3, 1u << 2);
  model.land_reference_flip(1, buffer, 2, 70, 1u << 27);
  model.land_reference_flip(1, buffer, 3, 5, (1u << 3) | (1u << 7));
  uint32_t double_flipped = model.reference(1, buffer).words[3 * width + 5];
  model.arm_scrub_read_error(1, 1, 1);
  model.land_reference_flip(1, buffer, 1, 100, 1u << 4);
  Stamp stamp;
  check(model.frame_start(0, &stamp), "sweeping start accepted");
  const Sweep* sweep = model.newest_sweep();
  check(sweep && sweep->camera == 1 && sweep->buffer == buffer && sweep->bursts.size() == size_t(2 * height),
        "sweep of camera 1's read buffer in bursts of 64 words");
  check(sweep && sweep->corrected == 2 && sweep->write_bursts == 2 && sweep->read_errors == 1, "sweep counts");
  check(sweep && sweep->bursts[0].strobes == (1ull << 3) && sweep->bursts[5].strobes == (1ull << 6) &&
            sweep->bursts[3].read_error && sweep->bursts[0].address == (buffer ? 0x380000u : 0x300000u),
        "written words and addresses");
  const std::vector<uint32_t>& swept = model.reference(1, buffer).words;
  check(swept[3] == clean[3] && swept[2 * width + 70] == clean[2 * width + 70], "corrected words restored");
  check(swept[3 * width + 5] == double_flipped, "uncorrectable word stays as read");
  check(swept[width + 100] == (clean[width + 100] ^ (1u << 4)), "burst with an error beat stays as read");
  check((model.apb_read(window(1, reg::kStatus)) & reg::kStatusScrubbing) && !(model.apb_read(reg::kStatus) & reg::kStatusScrubbing),
        "STATUS.scrubbing in the swept camera's window");
  check(scrub_read(model, 1, kScrubSweeps) == 0, "sweep counts at the frame's done");
  model.process(stamp, frame);
  model.frame_passed_last_unit();
  model.frame_done();
  check(scrub_read(model, 1, kScrubSweeps) == 1 && scrub_read(model, 1, kScrubCorrected) == 2 &&
            scrub_read(model, 1, kScrubReadError) == 1 && scrub_read(model, 0, kScrubSweeps) == 0,
        "per-camera counters");
  check((model.apb_read(reg::kErrStatus) & (1u << kCauseScrubRead)) && !(model.apb_read(reg::kErrCause) >> 31),
        "SCRUB_READ set, nothing logged");
  check(!(model.apb_read(window(1, reg::kStatus)) & reg::kStatusScrubbing), "scrubbing clear at the done");
  model.apb_write(window(1, reg::kScrubBase + 4 * kScrubSweeps), 0);
  check(scrub_read(model, 1, kScrubSweeps) == 0 && scrub_read(model, 1, kScrubCorrected) == 2, "counter clear");

  // A scrub write error stops the sweeps and the history of r's next frame
  camera_frame(model, 0, frame);
  check(model.newest_sweep() != nullptr, "third A sweeps");
  model.scrub_write_error(1);
  check(scrub_read(model, 1, kScrubWriteError) == 1 && (model.apb_read(reg::kErrStatus) & (1u << kCauseScrubWrite)),
        "SCRUB_WRITE counted");
  camera_frame(model, 0, frame);
  check(model.newest_sweep() == nullptr, "no sweep after a scrub write error");
  FrameResult b = camera_frame(model, 1, frame);
  check(!b.uses_reference && !b.stamp.no_history, "r's next frame without the reference");

  // A pending commit of r stops the sweeps, and so does an abort
  camera_frame(model, 0, frame);
  commit_camera(model, 1);
  camera_frame(model, 0, frame);
  check(model.newest_sweep() == nullptr, "no sweep while r's commit is pending");
  camera_frame(model, 1, frame);
  camera_frame(model, 0, frame);
  camera_frame(model, 0, frame);
  check(model.newest_sweep() != nullptr, "sweeps again after the commit");
  model.frame_start(0, &stamp);
  check(model.newest_sweep() != nullptr && model.scrubbing(1), "sweep in flight");
  uint32_t sweeps = scrub_read(model, 1, kScrubSweeps);
  model.fault(kCauseLineLength, 0, 1);
  model.abort_complete();
  check(scrub_read(model, 1, kScrubSweeps) == sweeps && !model.scrubbing(1), "an aborted sweep is not completed");
  camera_frame(model, 0, frame);
  camera_frame(model, 0, frame);
  check(model.newest_sweep() == nullptr, "no sweep before r's first frame after the abort");

  // TNR off in r's active set
  Model off;
  off.finish_init();
  scrub_cameras(off, width, height, 0x400);
  camera_frame(off, 1, frame);
  camera_frame(off, 0, frame);
  camera_frame(off, 0, frame);
  check(off.newest_sweep() == nullptr, "no sweep of a camera with the temporal denoiser off");
  check(off.apb_read(reg::kIrqEnable) == 0x1FFF, "IRQ_ENABLE reset");
}

// FOUR EXPOSURES
namespace {

RawFrame random_raw(int width, int height, int exposures, std::mt19937& rng) {
  RawFrame frame;
  frame.width = width;
  frame.height = height;
  frame.exposures = exposures;
  std::uniform_int_distribution<int> code(0, 4095);
  for (int e = 0; e < exposures; ++e) {
    frame.raw[e].resize(size_t(width) * height);
    for (uint16_t& value : frame.raw[e]) value = uint16_t(code(rng) >> (e % 3));
  }
  return frame;
}

}  // namespace

static void test_four_exposure_config() {
  Config config = Model::reset_config();
  Cfg reset = decode_config(config);
  check(!reset.four && reset.exposures == 3 && reset.ratio[3] == 256 && reset.white[3] == 4095 &&
            reset.knee[2] == 4095 && reset.slope[2] == 0 && reset.black[3][0] == 0,
        "reset settings of exposure 3 and exposure 2's knee");

  config.word[kCwStagger] = 3 | (5u << 8) | (2u << 16) | (9u << 24);
  config.word[kCwMergeRatio3] = 0x1234;
  config.word[kCwBlack3_01] = 11 | (12u << 16);
  config.word[kCwBlack3_01 + 1] = 13 | (14u << 16);
  config.word[kCwWhite3] = 3000;
  config.word[kCwMergeKnee2] = 2222 | (0x345u << 16);
  for (uint32_t count : {0u, 1u, 3u, 5u, 7u}) {
    config.word[kCwExposures] = count;
    check(!decode_config(config).four, "EXPOSURES " + std::to_string(count) + " runs three exposures");
  }
  config.word[kCwExposures] = 4;
  Cfg c = decode_config(config);
  check(c.four && c.exposures == 4, "EXPOSURES 4");
  check(c.d1 == 3 && c.d2 == 5 && c.d3 == 9 && c.cfa == 2, "D3 beside D1, D2 and the CFA order");
  check(c.ratio[3] == 0x1234 && c.white[3] == 3000 && c.knee[2] == 2222 && c.slope[2] == 0x345,
        "ratio 3, white 3 and knee 2");
  check(c.black[3][0] == 11 && c.black[3][1] == 12 && c.black[3][2] == 13 && c.black[3][3] == 14,
        "black levels of exposure 3");

  // Masks and read-back
  Model model;
  model.finish_init();
  model.apb_write(reg::kShadowBase + 4 * kCwExposures, 0xFFFFFFFF);
  check(model.apb_read(reg::kShadowBase + 4 * kCwExposures) == 7, "EXPOSURES reads back [2:0]");
  model.apb_write(reg::kShadowBase + 4 * kCwStagger, 0xFFFFFFFF);
  check(model.apb_read(reg::kShadowBase + 4 * kCwStagger) == 0x1F031F1F, "STAGGER keeps D3");
  model.apb_write(reg::kShadowBase + 4 * kCwMergeKnee2, 0xFFFFFFFF);
  check(model.apb_read(reg::kShadowBase + 4 * kCwMergeKnee2) == 0xFFFF0FFF, "MERGE_KNEE2 mask");
}

static void test_four_exposure_weights() {
  std::mt19937 rng(77);
  std::uniform_int_distribution<int> level(0, 4095);
  std::uniform_int_distribution<int> slope(0, 0x3000);
  std::uniform_int_distribution<int> coin(0, 3);
  Config config = Model::reset_config();
  long checked = 0, wrong_sum = 0, wrong_owner = 0, wrong_three = 0, wrong_cascade = 0;
  for (int trial = 0; trial < 200000; ++trial) {
    bool four = trial & 1;
    config.word[kCwExposures] = four ? 4 : 3;
    config.word[kCwMergeRatio] = 0x0400 | (0x1000u << 16);
    config.word[kCwMergeRatio3] = 0x4000;
    config.word[kCwMergeKnee0] = uint32_t(level(rng)) | (uint32_t(slope(rng)) << 16);
    config.word[kCwMergeKnee1] = uint32_t(level(rng)) | (uint32_t(slope(rng)) << 16);
    config.word[kCwMergeKnee2] = uint32_t(level(rng)) | (uint32_t(slope(rng)) << 16);
    config.word[kCwMergeCtrl] = trial % 3 == 0;
    Cfg cfg = decode_config(config);
    MergeInput in{};
    for (int e = 0; e < kExposures; ++e) {
      in.sat[e] = coin(rng) == 0;
      in.level[e] = uint32_t(level(rng));
      in.gained[e] = in.level[e] << 16;
    }
    MergeDecision decision = merge_decide(cfg, Model::default_tables().ghost, in);
    uint32_t sum = 0;
    for (int e = 0; e < kExposures; ++e) sum += decision.weight[e];
    wrong_sum += sum != 4096;
    int count = four ? 4 : 3;
    bool all = true;
    for (int e = 0; e < count; ++e) all = all && in.sat[e];
    for (int e = 0; e < kExposures; ++e) {
      bool allowed = e < count && (!in.sat[e] || (all && e == count - 1));
      wrong_owner += decision.weight[e] > 0 && !allowed;
    }
    if (!four) {
      // The cascade of release 1.2
      bool u0 = !in.sat[0], u1 = !in.sat[1], u2 = !in.sat[2];
      uint32_t knee0 = std::max(cfg.knee[0], 64);
      auto ramp = [&](int e, uint32_t knee) {
        uint64_t over = in.level[e] > knee ? in.level[e] - knee : 0;
        return 4096 - uint32_t(std::min<uint64_t>((over * cfg.slope[e]) >> 8, 4096));
      };
      uint32_t f0 = !u0 ? 0 : (!u1 && !u2) ? 4096 : ramp(0, knee0);
      uint32_t f1 = !u1 ? 0 : !u2 ? 4096 : ramp(1, cfg.knee[1]);
      uint32_t w0 = f0, w1 = ((4096 - f0) * f1) >> 12;
      if (!cfg.ghost_enable) {
        wrong_three += decision.weight[0] != w0 || decision.weight[1] != w1 ||
                       decision.weight[2] != 4096 - w0 - w1 || decision.weight[3] != 0;
      }
    } else if (!cfg.ghost_enable && !in.sat[0] && !in.sat[1] && !in.sat[2] && !in.sat[3]) {
      uint32_t knee2 = cfg.knee[2];
      uint64_t over = in.level[2] > knee2 ? in.level[2] - knee2 : 0;
      uint32_t ramp2 = 4096 - uint32_t(std::min<uint64_t>((over * cfg.slope[2]) >> 8, 4096));
      uint32_t rest = 4096 - decision.weight[0] - decision.weight[1];
      wrong_cascade += decision.weight[2] != ((rest * ramp2) >> 12);
    }
    ++checked;
  }
  check(wrong_sum == 0, std::to_string(wrong_sum) + " weight sets not summing to 4096");
  check(wrong_owner == 0, std::to_string(wrong_owner) + " weights on a saturated or absent exposure");
  check(wrong_three == 0, std::to_string(wrong_three) + " three-exposure weights off the cascade of three");
  check(wrong_cascade == 0, std::to_string(wrong_cascade) + " exposure 2 weights off its ramp");
  check(checked == 200000, "every trial ran");
}

static void test_four_exposure_frames() {
  const int width = 64, height = 16;
  std::mt19937 rng(1234);
  Config three = Model::reset_config();
  three.word[kCwFrameSize] = width | (uint32_t(height) << 16);
  three.word[kCwStagger] = 1 | (3u << 8);
  three.word[kCwBlack0_01] = 10 | (20u << 16);
  three.word[kCwWhite01] = 3900 | (3800u << 16);
  three.word[kCwWhite2] = 3700;
  three.word[kCwMergeRatio] = 0x0400 | (0x1000u << 16);
  three.word[kCwMergeKnee0] = 1500 | (0x200u << 16);
  three.word[kCwMergeKnee1] = 1200 | (0x300u << 16);
  three.word[kCwDpc] = (1u << 31) | 600;
  Tables tables = Model::default_tables();
  RawFrame frame = random_raw(width, height, 3, rng);
  for (int x = 8; x < 24; ++x) {
    for (int e = 0; e < 3; ++e) frame.raw[e][2 * width + x] = 4095;
  }
  FrameResult base = Model::compute(three, tables, Stamp{}, frame);
  check(base.exposures == 3, "three-exposure result");

  // Exposure 3's settings do not reach a three-exposure frame
  Config loaded = three;
  loaded.word[kCwStagger] |= 16u << 24;
  loaded.word[kCwMergeRatio3] = 0x8000;
  loaded.word[kCwBlack3_01] = 0x00C800C8;
  loaded.word[kCwBlack3_01 + 1] = 0x00C800C8;
  loaded.word[kCwWhite3] = 1;
  loaded.word[kCwMergeKnee2] = 7 | (0xFFFFu << 16);
  loaded.word[kCwExposures] = 5;
  RawFrame with_plane = frame;
  with_plane.raw[3].assign(size_t(width) * height, 4095);
  FrameResult same = Model::compute(loaded, tables, Stamp{}, with_plane);
  check(same.merged == base.merged && same.y == base.y && same.u == base.u && same.v == base.v,
        "three-exposure frame independent of exposure 3's settings");
  bool lane3_zero = true;
  for (size_t i = 0; i < same.fe_level[3].size(); ++i) {
    lane3_zero &= same.fe_level[3][i] == 0 && same.fe_value[3][i] == 0 && same.fe_saturated[3][i] == 0 &&
                  same.align[3][i] == 0 && same.align_flag[3][i] == 0;
  }
  check(lane3_zero, "exposure 3 zero and unflagged in a three-exposure frame");

  // The same frame with a saturated exposure 3 takes the three-exposure
  // weights, except where exposures 0 to 2 all saturate.
  Config four = three;
  four.word[kCwExposures] = 4;
  four.word[kCwStagger] |= 5u << 24;
  four.word[kCwMergeRatio3] = 0x4000;
  four.word[kCwMergeKnee2] = 900 | (0x400u << 16);
  RawFrame four_frame = frame;
  four_frame.exposures = 4;
  four_frame.raw[3].assign(size_t(width) * height, 4095);
  FrameResult result = Model::compute(four, tables, Stamp{}, four_frame);
  check(result.exposures == 4, "four-exposure result");
  long differ = 0, full = 0, full_wrong = 0;
  for (size_t i = 0; i < result.merged.size(); ++i) {
    bool all = base.fe_saturated[0][i] && base.fe_saturated[1][i] && base.fe_saturated[2][i];
    if (!all) {
      differ += result.merged[i] != base.merged[i];
    } else {
      ++full;
      uint64_t q = (uint64_t(result.fe_value[3][i]) * 0x4000) >> 8;
      uint64_t fine = std::min(q, 4 * (uint64_t(4095) << 22));
      full_wrong += result.merged[i] != round_wide((4096 * fine + (1u << 13)) >> 14, kClassSaturated);
    }
  }
  check(differ == 0, std::to_string(differ) + " pixels differ from the three-exposure frame");
  check(full > 0 && full_wrong == 0, "fully saturated pixels take exposure 3 (" + std::to_string(full) + " pixels)");
  check(result.events.count[kCntDpcReplaced] >= base.events.count[kCntDpcReplaced],
        "DPC counts cover exposure 3");

  // Flips on exposure 3 count in four-exposure frames only
  Injection injection;
  injection.pool.push_back({3, 4, 10, 1, 0, -1});
  injection.fe_window.push_back({3, 6, 20, 1, 0, -1});
  FrameResult flipped = Model::compute(four, tables, Stamp{}, four_frame, injection);
  check(flipped.events.count[kCntAlignCorrected] == 1 && flipped.events.count[kCntFeCorrected] == 1,
        "exposure 3 flips corrected and counted");
  FrameResult ignored = Model::compute(three, tables, Stamp{}, frame, injection);
  check(ignored.events.count[kCntAlignCorrected] == 0 && ignored.events.count[kCntFeCorrected] == 0,
        "no exposure 3 store in a three-exposure frame");

  // Double precision takes the same weights
  DoubleResult precise = Model::compute_double(four, tables, four_frame, &result);
  RedStats stats = merge_accuracy(precise, result);
  check(stats.count > 0 && stats.max_red <= 0.1, "four-exposure merge within 0.1 %");
}

static void test_four_exposure_history() {
  const int width = 64, height = 16;
  Model model;
  model.finish_init();
  write_camera(model, 0, kCwFrameSize, width | (uint32_t(height) << 16));
  write_camera(model, 0, kCwTnrCtrl, 0x401);
  write_camera(model, 0, kCwToneCtrl, 3);
  write_camera(model, 0, kCwRefBase0Lo, 0x100000);
  write_camera(model, 0, kCwRefBase1Lo, 0x180000);
  write_camera(model, 0, kCwRefStride, 4 * width);
  commit_camera(model, 0);
  model.apb_write(reg::kCtrl, 3);
  RawFrame frame = flat_frame(width, height, 700);
  frame.raw[3].clear();
  Stamp first, second;
  camera_frame(model, 0, frame, &first);
  check(model.ltm_built(0), "zone gains built by the three-exposure frame");

  write_camera(model, 0, kCwExposures, 4);
  write_camera(model, 0, kCwStagger, 2u << 24);
  commit_camera(model, 0);
  frame.exposures = 4;
  frame.raw[3].assign(size_t(width) * height, 40);
  FrameResult result = camera_frame(model, 0, frame, &second);
  check(!second.no_history && result.uses_reference, "a commit of EXPOSURES keeps the history");
  check(result.ltm_active, "a commit of EXPOSURES keeps the zone grid");
  check(result.exposures == 4, "the committed frame has four exposures");
}

static void test_line_order() {
  // Count, order and lags of the line sequence in both modes
  for (int exposures : {3, 4}) {
    for (tb::Stagger stagger : {tb::Stagger{0, 0, 0}, tb::Stagger{2, 6, 9}, tb::Stagger{0, 0, 16},
                                tb::Stagger{16, 16, 16}, tb::Stagger{1, 3, 3}}) {
      const int height = 20;
      std::vector<tb::LineEntry> lines = tb::line_sequence(height, stagger, exposures);
      std::string name = std::to_string(exposures) + " exposures, D " + std::to_string(stagger.d1) + " " +
                         std::to_string(stagger.d2) + " " + std::to_string(stagger.d3);
      check(lines.size() == size_t(exposures * height), name + ": every line once");
      int lag[4] = {0, stagger.d1, stagger.d2, stagger.d3};
      int next[4] = {0, 0, 0, 0};
      int last_period = -1, last_exposure = -1;
      bool in_order = true;
      for (const tb::LineEntry& entry : lines) {
        in_order &= entry.exposure >= 0 && entry.exposure < exposures && entry.line == next[entry.exposure]++;
        int period = entry.line + lag[entry.exposure];
        in_order &= period > last_period || (period == last_period && entry.exposure > last_exposure);
        last_period = period;
        last_exposure = entry.exposure;
      }
      check(in_order, name + ": period order, exposures in index order within a period");
      int longest = exposures == 4 ? stagger.d3 : stagger.d2;
      check(last_period == height - 1 + longest, name + ": last period");
    }
  }
  std::vector<tb::LineEntry> old_form = tb::line_sequence(16, 2, 5);
  std::vector<tb::LineEntry> new_form = tb::line_sequence(16, tb::Stagger{2, 5, 11}, 3);
  bool same = old_form.size() == new_form.size();
  for (size_t i = 0; same && i < old_form.size(); ++i) {
    same = old_form[i].exposure == new_form[i].exposure && old_form[i].line == new_form[i].line;
  }
  check(same, "three-exposure order ignores D3");

  // Beats of a four-exposure frame, and an exposure-index fault on exposure 3
  RawFrame frame = flat_frame(64, 16, 5);
  frame.exposures = 4;
  for (int e = 0; e < 4; ++e) frame.raw[e].assign(64 * 16, uint16_t(100 * (e + 1)));
  tb::StreamSource source;
  tb::FaultPlan plan;
  plan.kind = tb::StreamFault::kExposureIndex;
  plan.exposure = 3;
  plan.line = 7;
  tb::ExpectedFault expected = source.push_frame(frame, tb::Stagger{1, 2, 4}, tb::GapSettings{}, plan);
  check(expected.valid && expected.cause == kCauseExposureIndex && expected.exposure == 3 && expected.line == 7,
        "exposure-index fault on exposure 3 expected");
  int beats[4] = {0, 0, 0, 0};
  int wrong_data = 0, wrong_index = 0;
  std::vector<int> line_exposure;
  int line_index = -1;
  for (uint64_t cycle = 0; cycle < 20000 && !source.idle(); ++cycle) {
    source.tick(cycle, true);
    const tb::StreamPins& pins = source.pins();
    if (!pins.tvalid) continue;
    int exposure = (pins.tuser >> tb::kUserExposureShift) & 3;
    if (line_index < 0) line_exposure.push_back(exposure);
    line_index = pins.tlast ? -1 : line_index + 1;
    if (line_exposure.back() != exposure) {
      ++wrong_index;
      continue;
    }
    ++beats[exposure];
    wrong_data += (pins.tdata & 0xFFF) != uint32_t(100 * (exposure + 1));
  }
  check(beats[0] == 512 && beats[1] == 512 && beats[2] == 512 && beats[3] == 511,
        "every line of four exposures sent");
  check(wrong_index == 1 && wrong_data == 0, "one beat with another exposure's index");
}

// RGB-IR
namespace {

uint32_t pattern_word(int pattern, int phase) { return uint32_t(pattern) | (uint32_t(phase) << 8); }

Cfg rgbir_cfg(int pattern, int phase, int width = 64, int height = 16) {
  Config config = Model::reset_config();
  config.word[kCwFrameSize] = uint32_t(width) | (uint32_t(height) << 16);
  config.word[kCwPattern] = pattern_word(pattern, phase);
  return decode_config(config);
}

Sample code_sample(int value, uint8_t cls = kClassValid) { return round_wide(uint64_t(value) << 14, cls); }

// Mosaic of one level per channel on every exposure
RawFrame channel_frame(int width, int height, int pattern, int phase, int cfa, const uint16_t level[4]) {
  RawFrame frame = flat_frame(width, height, 0);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      uint16_t code = level[site_channel(pattern, phase, cfa, x, y)];
      for (auto& plane : frame.raw) plane[size_t(y) * width + x] = code;
    }
  }
  return frame;
}

uint32_t mean_q(uint64_t sum, int n) {
  const uint64_t q[5] = {0, 1ull << 27, 1ull << 26, 44739243ull, 1ull << 25};
  return uint32_t((sum * q[n] + (1ull << 26)) >> 27);
}

}  // namespace

static void test_rgbir_channels() {
  // 2x2 cell and its R and B exchange, phase[3] ignored
  check(site_channel(kPatternRgbIr2, 0, 0, 0, 0) == kChannelG && site_channel(kPatternRgbIr2, 0, 0, 1, 0) == kChannelR &&
            site_channel(kPatternRgbIr2, 0, 0, 0, 1) == kChannelB && site_channel(kPatternRgbIr2, 0, 0, 1, 1) == kChannelIr,
        "2x2 cell");
  check(site_channel(kPatternRgbIr2, 4, 0, 1, 0) == kChannelB && site_channel(kPatternRgbIr2, 1, 0, 0, 0) == kChannelR &&
            site_channel(kPatternRgbIr2, 2, 0, 0, 0) == kChannelB,
        "2x2 phases");
  for (int phase = 0; phase < 8; ++phase) {
    bool same = true;
    for (int y = 0; y < 4; ++y) {
      for (int x = 0; x < 4; ++x) {
        same &= site_channel(kPatternRgbIr2, phase, 0, x, y) == site_channel(kPatternRgbIr2, phase | 8, 3, x, y);
      }
    }
    check(same, "2x2 ignores phase[3] and the CFA order, phase " + std::to_string(phase));
  }

  // 4x4 tile in every phase
  for (int phase = 0; phase < 16; ++phase) {
    int count[4] = {};
    for (int y = 0; y < 4; ++y) {
      for (int x = 0; x < 4; ++x) ++count[site_channel(kPatternRgbIr4, phase, 0, x, y)];
    }
    check(count[kChannelR] == 2 && count[kChannelG] == 8 && count[kChannelIr] == 4 && count[kChannelB] == 2,
          "4x4 tile counts, phase " + std::to_string(phase));
  }
  check(site_channel(kPatternRgbIr4, 0, 0, 0, 0) == kChannelB && site_channel(kPatternRgbIr4, 0, 0, 2, 0) == kChannelR &&
            site_channel(kPatternRgbIr4, 0, 0, 1, 1) == kChannelIr && site_channel(kPatternRgbIr4, 0, 0, 0, 2) == kChannelR,
        "4x4 tile");
  check(site_channel(kPatternRgbIr4, 2, 0, 0, 0) == kChannelR && site_channel(kPatternRgbIr4, 8, 0, 0, 0) == kChannelR,
        "4x4 column and row shifts");

  // Bayer and code 3 follow the CFA order
  for (int cfa = 0; cfa < 4; ++cfa) {
    for (int y = 0; y < 2; ++y) {
      for (int x = 0; x < 2; ++x) {
        int colour = bayer_colour(cfa, x, y);
        int want = colour == 0 ? kChannelR : colour == 3 ? kChannelB : kChannelG;
        check(site_channel(kPatternBayer, 0, cfa, x, y) == want && site_channel(kPatternReserved, 5, cfa, x, y) == want,
              "Bayer channel, cfa " + std::to_string(cfa));
      }
    }
  }
  check(site_channel(kPatternRgbIr4, 0, 0, -1, -1) == site_channel(kPatternRgbIr4, 0, 0, 3, 3), "sites outside the frame");
}

static void test_rgbir_flat() {
  const uint16_t level[4] = {400, 1200, 800, 2500};  // R, G, IR, B
  const struct {
    int pattern, phase, cfa;
  } cases[] = {{kPatternRgbIr2, 0, 0}, {kPatternRgbIr2, 5, 2}, {kPatternRgbIr2, 11, 1},
               {kPatternRgbIr4, 0, 0}, {kPatternRgbIr4, 6, 3}, {kPatternRgbIr4, 15, 1}};
  for (const auto& entry : cases) {
    Model model;
    model.finish_init();
    write_frame_size(model, 64, 16);
    model.apb_write(reg::kShadowBase + 4 * kCwStagger, uint32_t(entry.cfa) << 16);
    model.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern_word(entry.pattern, entry.phase));
    model.apb_write(reg::kCtrl, 3);
    FrameResult result =
        model.run_frame(channel_frame(64, 16, entry.pattern, entry.phase, entry.cfa, level));
    std::string name = std::to_string(entry.pattern) + " phase " + std::to_string(entry.phase);
    // An IR site in a 4x4 corner can have both candidates of R or B outside
    // the frame with their partners, and then that estimate is 0.
    bool rgb = true, ir = true;
    for (size_t i = 0; i < result.demosaic.size(); ++i) {
      int row = int(i) / 64, col = int(i) % 64;
      bool corner = (row < 2 || row >= 14) && (col < 2 || col >= 62);
      bool may_be_empty = entry.pattern == kPatternRgbIr4 && corner &&
                          site_channel(entry.pattern, entry.phase, entry.cfa, col, row) == kChannelIr;
      auto exact = [&](uint32_t estimate, int channel) {
        return estimate == uint32_t(level[channel]) << 6 || (may_be_empty && estimate == 0);
      };
      rgb &= exact(result.demosaic[i].r, kChannelR) && exact(result.demosaic[i].g, kChannelG) &&
             exact(result.demosaic[i].b, kChannelB);
      ir &= exact(result.demosaic_ir[i], kChannelIr) && !result.demosaic_ir_saturated[i];
    }
    check(rgb, "channel-flat RGB-IR demosaics exactly, pattern " + name);
    check(ir, "flat IR estimate, pattern " + name);
    bool plane = result.ir.size() == 32 * 8 && result.ir_sample.size() == 32 * 8;
    for (size_t i = 0; plane && i < result.ir.size(); ++i) {
      plane &= result.ir_sample[i] == uint32_t(level[kChannelIr]) << 6 && result.ir[i] == (level[kChannelIr] + 2) / 4;
    }
    check(plane, "IR plane of the bypassed curve, pattern " + name);
    check(!result.stamp.ir_plane && result.crc_ir == 0 && result.ir_rows().empty(),
          "no IR plane written without IR_PLANE.enable");
  }
}

// Hand-built windows through the demosaic alone
static void test_rgbir_rules() {
  const int width = 64, height = 16;
  auto run_demosaic = [&](const Cfg& cfg, const Plane<Sample>& plane, IrPlanes* ir) {
    StoreView view;
    view.base = &plane;
    return demosaic(cfg, plane, view, ir);
  };
  auto fill = [&](const Cfg& cfg, const int value[4]) {
    Plane<Sample> plane(width, height);
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) plane.at(y, x) = code_sample(value[channel_at(cfg, x, y)]);
    }
    return plane;
  };
  const int base[4] = {40, 60, 30, 90};

  // 2x2: the flatter diagonal pair, the pair of the first tap on a tie
  {
    Cfg cfg = rgbir_cfg(kPatternRgbIr2, 0);
    Plane<Sample> plane = fill(cfg, base);
    const int y = 5, x = 5;  // IR site
    check(channel_at(cfg, x, y) == kChannelIr, "2x2 centre is IR");
    plane.at(y - 1, x - 1) = code_sample(10);
    plane.at(y + 1, x + 1) = code_sample(30);
    plane.at(y - 1, x + 1) = code_sample(40);
    plane.at(y + 1, x - 1) = code_sample(60);
    auto lin = [&](int dy, int dx) -> uint64_t { return plane.at(y + dy, x + dx).lin(); };
    check(lin(1, 1) - lin(-1, -1) == lin(1, -1) - lin(-1, 1), "equal differences");
    std::vector<Rgb> rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[y * width + x].g == mean_q(lin(-1, -1) + lin(1, 1), 2), "tie takes the pair of P(-1, -1)");
    plane.at(y + 1, x - 1) = code_sample(45);
    rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[y * width + x].g == mean_q(lin(-1, 1) + lin(1, -1), 2), "the pair with the smaller difference");
    plane.at(y - 1, x + 1) = code_sample(40, kClassInvalid);
    rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[y * width + x].g == mean_q(lin(-1, -1) + lin(1, 1) + lin(1, -1), 3), "an invalid tap leaves a mean of three");
  }

  // 4x4: n = 3 and the exact mean of three equal taps
  {
    Cfg cfg = rgbir_cfg(kPatternRgbIr4, 0);
    const int y = 4, x = 6;  // R site, G in ring 1
    check(channel_at(cfg, x, y) == kChannelR, "4x4 centre is R");
    for (int v : {1, 77, 1000, 4095}) {
      Plane<Sample> plane = fill(cfg, base);
      plane.at(y - 1, x) = code_sample(3, kClassInvalid);
      for (const auto& [dy, dx] : {std::pair{1, 0}, std::pair{0, -1}, std::pair{0, 1}}) plane.at(y + dy, x + dx) = code_sample(v);
      std::vector<Rgb> rgb = run_demosaic(cfg, plane, nullptr);
      check(rgb[y * width + x].g == plane.at(y + 1, x).lin(), "three equal taps give their value, v " + std::to_string(v));
      check(mean_q(3 * (uint64_t(v) << 6), 3) == uint32_t(v) << 6, "Q[3] is exact for three equal values");
    }
    Plane<Sample> plane = fill(cfg, base);
    plane.at(y - 1, x) = code_sample(3, kClassInvalid);
    plane.at(y + 1, x) = code_sample(1);
    plane.at(y, x - 1) = code_sample(1);
    plane.at(y, x + 1) = code_sample(2);
    std::vector<Rgb> rgb = run_demosaic(cfg, plane, nullptr);
    uint64_t sum = plane.at(y + 1, x).lin() + plane.at(y, x - 1).lin() + plane.at(y, x + 1).lin();
    check(rgb[y * width + x].g == mean_q(sum, 3) && mean_q(sum, 3) == uint32_t((sum + 1) / 3),
          "mean of three with Q[3]");

    // IR of an R site: the saturated tap counts only in the chosen pair
    plane = fill(cfg, base);
    plane.at(y - 1, x - 1) = code_sample(30, kClassSaturated);
    plane.at(y + 1, x + 1) = code_sample(50);
    IrPlanes ir;
    rgb = run_demosaic(cfg, plane, &ir);
    check(ir.estimate[y * width + x] == uint32_t(30) << 6 && !ir.saturated[y * width + x],
          "the flat pair wins, no saturated flag");
    plane.at(y + 1, x + 1) = code_sample(30);
    rgb = run_demosaic(cfg, plane, &ir);
    check(ir.saturated[y * width + x], "a saturated tap in the chosen pair");

    Config config = Model::reset_config();
    config.word[kCwPattern] = pattern_word(kPatternRgbIr4, 0);
    config.word[kCwCcmIr0] = uint32_t(0xFC00) << 16;  // c[1][3] = -0.25
    Cfg matrix = decode_config(config);
    std::vector<Rgb> out = colour_matrix(matrix, rgb, &ir);
    size_t i = y * width + x;
    check(out[i].r == rgb[i].r && out[i].g == kLinMax && out[i].b == rgb[i].b,
          "a saturated IR estimate saturates the rows that use it");
    ir.saturated[i] = 0;
    out = colour_matrix(matrix, rgb, &ir);
    uint32_t want = uint32_t(std::max<int64_t>(0, (int64_t(4096) * rgb[i].g - 1024 * int64_t(ir.estimate[i]) + 2048) >> 12));
    check(out[i].g == want, "IR column subtracts");
    config.word[kCwPattern] = 0;
    out = colour_matrix(decode_config(config), rgb, &ir);
    check(out[i].g == rgb[i].g, "no IR column in Bayer frames");
  }

  // 4x4: a G site at the right edge, its B outside, falls back to ring 5
  {
    Cfg cfg = rgbir_cfg(kPatternRgbIr4, 0);
    const int y = 4, x = width - 1;
    check(channel_at(cfg, x, y) == kChannelG && channel_at(cfg, x - 1, y) == kChannelR &&
              channel_at(cfg, x - 1, y - 2) == kChannelB && channel_at(cfg, x - 1, y + 2) == kChannelB,
          "4x4 right edge sites");
    Plane<Sample> plane = fill(cfg, base);
    plane.at(y - 2, x - 1) = code_sample(70);
    plane.at(y + 2, x - 1) = code_sample(91);
    plane.at(y, x - 1) = code_sample(45);
    std::vector<Rgb> rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[y * width + x].b == mean_q(plane.at(y - 2, x - 1).lin() + plane.at(y + 2, x - 1).lin(), 2),
          "B from the two sites of ring 5");
    check(rgb[y * width + x].r == plane.at(y, x - 1).lin(), "R from its one site of ring 1");
    plane.at(y + 2, x - 1) = code_sample(91, kClassInvalid);
    rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[y * width + x].b == plane.at(y - 2, x - 1).lin(), "one site of ring 5 left");
    plane.at(y - 2, x - 1) = code_sample(70, kClassInvalid);
    rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[y * width + x].b == 0, "no ring left gives 0");

    // G of an IR row, R below and B above in ring 1
    const int gy = 1, gx = 4;
    check(channel_at(cfg, gx, gy) == kChannelG && channel_at(cfg, gx, gy + 1) == kChannelR &&
              channel_at(cfg, gx, gy - 1) == kChannelB,
          "4x4 G of an IR row");
    plane = fill(cfg, base);
    rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[gy * width + gx].b == plane.at(gy - 1, gx).lin() && rgb[gy * width + gx].r == plane.at(gy + 1, gx).lin(),
          "R and B of ring 1 inside the frame");
  }

  // 4x4 corner: a partner through the centre stands in for a tap outside
  {
    Cfg cfg = rgbir_cfg(kPatternRgbIr4, 0);
    Plane<Sample> plane = fill(cfg, base);  // B site at (0, 0), R in ring 4
    plane.at(0, 2) = code_sample(81);
    plane.at(2, 0) = code_sample(99);
    std::vector<Rgb> rgb = run_demosaic(cfg, plane, nullptr);
    check(rgb[0].r == plane.at(2, 0).lin(), "each pair doubles its inside tap, the pair of P(-2, 0) wins the tie");
  }

  // 4x4 corner: a candidate whose partner lies outside too is left out
  {
    Cfg cfg = rgbir_cfg(kPatternRgbIr4, 5);
    check(channel_at(cfg, 0, 0) == kChannelIr && channel_at(cfg, 1, -1) == kChannelR &&
              channel_at(cfg, -1, 1) == kChannelR && channel_at(cfg, 1, 1) == kChannelB &&
              channel_at(cfg, -1, -1) == kChannelB,
          "4x4 IR corner with R on the outside diagonals");
    Plane<Sample> plane = fill(cfg, base);
    plane.at(1, 1) = code_sample(77);
    IrPlanes ir;
    std::vector<Rgb> rgb = run_demosaic(cfg, plane, &ir);
    check(rgb[0].r == 0, "no R candidate left, and no B read through the edge mirror");
    check(rgb[0].b == plane.at(1, 1).lin(), "B of P(-1, -1) from its partner");
    check(rgb[0].g == plane.at(0, 1).lin() && ir.estimate[0] == plane.at(0, 0).lin(), "G and IR of the corner");
  }
}

static void test_rgbir_front_end() {
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern_word(kPatternRgbIr4, 0));
  model.apb_write(reg::kShadowBase + 4 * 3, 10 | (20u << 16));   // slots R, G
  model.apb_write(reg::kShadowBase + 4 * 4, 30 | (40u << 16));   // slots IR, B
  model.apb_write(reg::kShadowBase + 4 * 11, 0x80000000u | 100);  // DPC
  model.apb_write(reg::kCtrl, 3);
  const uint16_t level[4] = {500, 600, 700, 900};
  RawFrame frame = channel_frame(64, 16, kPatternRgbIr4, 0, 0, level);
  const int y = 6, x = 8;  // R site with B on its axes
  check(site_channel(kPatternRgbIr4, 0, 0, x, y) == kChannelR, "4x4 R site");
  frame.raw[0][y * 64 + x] = 4000;
  FrameResult result = model.run_frame(frame);
  bool slots = true;
  for (int row = 0; row < 16; ++row) {
    for (int col = 0; col < 64; ++col) {
      int channel = site_channel(kPatternRgbIr4, 0, 0, col, row);
      const int black[4] = {10, 20, 30, 40};
      if (row != y || col != x) slots &= result.fe_level[0][row * 64 + col] == uint32_t(level[channel] - black[channel]);
    }
  }
  check(slots, "black slot by channel");
  check(result.fe_level[0][y * 64 + x] == 500 - 10, "hot R replaced by its diagonals");
  check(result.events.count[kCntDpcReplaced] == 1, "one replacement");
  check(result.fe_level[0][0] == 900 - 40 && result.fe_level[0][2] == 500 - 10, "edge sites keep their channel");

  // Corner: three diagonals of R at (1, 0) lie outside, two with their partners
  Model corner;
  corner.finish_init();
  write_frame_size(corner, 64, 16);
  corner.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern_word(kPatternRgbIr4, 1));
  corner.apb_write(reg::kShadowBase + 4 * 3, 10 | (20u << 16));
  corner.apb_write(reg::kShadowBase + 4 * 4, 30 | (40u << 16));
  corner.apb_write(reg::kShadowBase + 4 * 11, 0x80000000u | 100);
  corner.apb_write(reg::kCtrl, 3);
  check(site_channel(kPatternRgbIr4, 1, 0, 1, 0) == kChannelR && site_channel(kPatternRgbIr4, 1, 0, 3, 2) == kChannelR &&
            site_channel(kPatternRgbIr4, 1, 0, 1, 2) == kChannelB,
        "4x4 corner sites");
  frame = channel_frame(64, 16, kPatternRgbIr4, 1, 0, level);
  frame.raw[0][1] = 4000;
  result = corner.run_frame(frame);
  check(result.fe_level[0][1] == 500 - 10, "hot R in the corner replaced from R taps alone");
  check(result.events.count[kCntDpcReplaced] == 1, "one replacement in the corner");
}

static void test_rgbir_sdn_and_store() {
  const int width = 64, height = 16;
  Config config = Model::reset_config();
  config.word[kCwFrameSize] = width | (height << 16);
  config.word[kCwPattern] = pattern_word(kPatternRgbIr4, 0);
  config.word[kCwSdnCtrl] = 1;
  Cfg cfg = decode_config(config);
  Plane<Sample> plane(width, height);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      int channel = channel_at(cfg, x, y);
      plane.at(y, x) = code_sample(channel == kChannelR ? 40 + (x + y) % 8 : 40);
    }
  }
  std::vector<uint16_t> table(16, 64);
  StoreView view;
  view.base = &plane;
  std::vector<SdnChoice> choices;
  sdn_filter(cfg, table, plane, view, &choices);
  bool diagonal = true, all = false;
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      int channel = channel_at(cfg, x, y);
      int direction = choices[size_t(y) * width + x].direction;
      if (channel == kChannelR || channel == kChannelB) diagonal &= direction >= 2;
      else all |= direction < 2;
    }
  }
  check(diagonal, "R and B of 4x4 take directions 2 and 3 only");
  check(all, "other sites take the axial directions");

  // Corner: every diagonal tap of R at (1, 0) reads R at (3, 2), the edge mirror would give B at (1, 2)
  {
    config.word[kCwPattern] = pattern_word(kPatternRgbIr4, 1);
    Cfg corner = decode_config(config);
    check(channel_at(corner, 1, 0) == kChannelR && channel_at(corner, 3, 2) == kChannelR &&
              channel_at(corner, 1, 2) == kChannelB,
          "4x4 corner sites");
    Plane<Sample> corner_plane(width, height);
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) corner_plane.at(y, x) = code_sample(40);
    }
    corner_plane.at(2, 3) = code_sample(60);
    StoreView corner_view;
    corner_view.base = &corner_plane;
    std::vector<Sample> out = sdn_filter(corner, table, corner_plane, corner_view, &choices);
    int64_t c = corner_plane.at(0, 1).lin(), r = corner_plane.at(2, 3).lin();
    check(choices[1].direction == 2 && out[1] == round_wide(uint64_t(256 * c + 64 * (2 * r - 2 * c)), kClassValid),
          "corner R filtered from R taps alone");
  }

  // An R pixel lost in the store is concealed from x - 4 and x + 4
  Plane<Sample> stored(width, height);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) stored.at(y, x) = code_sample(channel_at(cfg, x, y) == kChannelR ? 20 + x : 90);
  }
  uint32_t lose = 0;
  for (int bit = 0; bit < 23 && !lose; ++bit) {
    ProtDecode decoded = prot_decode(prot_encode(stored.at(4, 10)) ^ (3u << bit));
    if (decoded.head_fail || decoded.mantissa_fail) lose = 3u << bit;
  }
  const int rx = 10, ry = 4;
  check(channel_at(cfg, rx, ry) == kChannelR && lose, "lost R pixel");
  Events events;
  StoreView concealed = line_store(stored, {{0, ry, rx, lose, ry + 1}}, events, kCntDmsCorrected, 4, false, &cfg);
  Tap tap = concealed.at(ry + 1, ry, rx);
  check(tap.cls == kClassConcealed && tap.wide == (stored.at(ry, rx - 4).wide() + stored.at(ry, rx + 4).wide()) >> 1,
        "concealed from the R sites four columns away");
  StoreView edge = line_store(stored, {{0, ry, 2, lose, ry + 1}}, events, kCntDmsCorrected, 4, false, &cfg);
  check(edge.at(ry + 2, ry, 2).wide == stored.at(ry, 6).wide(), "first beats take x + 4 alone");
  StoreView bayer = line_store(stored, {{0, ry, rx, lose, ry + 1}}, events, kCntDmsCorrected, 4, false, nullptr);
  check(bayer.at(ry + 1, ry, rx).wide == stored.at(ry, rx - 2).wide(), "Bayer conceals from x - 2 and x + 2");
}

static void test_rgbir_plane() {
  Model model;
  model.finish_init();
  write_frame_size(model, 64, 16);
  model.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern_word(kPatternRgbIr4, 5));
  model.apb_write(reg::kShadowBase + 4 * kCwToneCtrl, 1);
  model.apb_write(reg::kShadowBase + 4 * kCwIrBaseLo, 0x40000000u);
  model.apb_write(reg::kShadowBase + 4 * kCwIrBaseHi, 0x12);
  model.apb_write(reg::kShadowBase + 4 * kCwIrPlane, 0x80000000u | 128);
  check(model.apb_read(reg::kShadowBase + 4 * kCwIrPlane) == (0x80000000u | 128), "IR_PLANE reads back");
  check(Model::reset_config().word[kCwIrPlane] == 3840, "IR_PLANE stride resets to 3840");
  for (int entry = 0; entry < 128; ++entry) model.apb_write(reg::kTableIrBase + 4 * entry, uint32_t(32 * entry));
  check(model.apb_read(reg::kTableIrBase + 4 * 127) == 32 * 127, "IR table window");
  model.apb_write(reg::kCtrl, 3);
  RawFrame frame = flat_frame(64, 16, 0);
  for (size_t i = 0; i < frame.raw[0].size(); ++i) {
    for (auto& plane : frame.raw) plane[i] = uint16_t((i * 37) % 4096);
  }
  FrameResult result = model.run_frame(frame);
  check(result.stamp.ir_plane && result.stamp.bank[kTableIr] == 1, "stamp of an RGB-IR frame with its IR plane");

  // Samples in plane order through the IR table, not TONE
  const Tables& tables = model.table_bank(1);
  bool samples = true;
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < 64; ++x) {
      if (site_channel(kPatternRgbIr4, 5, 0, x, y) != kChannelIr) continue;
      size_t k = size_t(y / 2) * 32 + x / 2;
      samples &= result.ir_sample[k] == result.sdn[y * 64 + x].lin();
      uint32_t curve = tone_curve(tables.ir, result.ir_sample[k]);
      samples &= result.ir_display[k] == curve && result.ir[k] == std::min<uint32_t>((curve + 2) >> 2, 1023);
    }
  }
  check(samples, "IR samples of the IR sites through the IR curve");

  std::vector<ByteRow> rows = result.ir_rows();
  check(rows.size() == 8 && rows[3].addr == 0x1240000000ull + 3 * 128 && rows[3].bytes.size() == 64,
        "IR rows at IR_BASE + r * stride");
  std::vector<uint8_t> bytes;
  for (uint16_t sample : result.ir) {
    bytes.push_back(uint8_t(sample << 6));
    bytes.push_back(uint8_t(sample >> 2));
  }
  check(result.crc_ir == crc32_ieee(bytes.data(), bytes.size()) && result.crc_ir != 0, "IR plane CRC");
  check(model.apb_read(reg::kCrcIr) == result.crc_ir, "CRC_IR after frame done");

  // A commit to Bayer with the IR plane left enabled
  model.apb_write(reg::kShadowBase + 4 * kCwPattern, 0);
  model.apb_write(reg::kCtrl, 3);
  FrameResult bayer = model.run_frame(frame);
  check(!bayer.stamp.ir_plane && bayer.crc_ir == 0 && bayer.ir.empty() && model.apb_read(reg::kCrcIr) == 0,
        "a Bayer frame writes no IR plane and CRC_IR reads 0");
  check(bayer.stamp.no_history, "a change of pattern leaves the frame without history");
}

// Bayer frames give the results of the 3 x 3 design whatever the RGB-IR words hold
static void test_rgbir_bayer_unchanged() {
  auto setup = [](Model& model, bool rgbir_words, uint32_t pattern) {
    model.finish_init();
    write_frame_size(model, 64, 16);
    model.apb_write(reg::kShadowBase + 4 * kCwToneCtrl, 1);
    model.apb_write(reg::kShadowBase + 4 * kCwSdnCtrl, 1);
    model.apb_write(reg::kShadowBase + 4 * kCwDpc, 0x80000000u | 200);
    model.apb_write(reg::kShadowBase + 4 * kCwStagger, 2u << 16);
    if (rgbir_words) {
      model.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern);
      model.apb_write(reg::kShadowBase + 4 * kCwCcmIr0, 0xF000F000u);
      model.apb_write(reg::kShadowBase + 4 * kCwCcmIr1, 0x0000F000u);
      model.apb_write(reg::kShadowBase + 4 * kCwIrPlane, 0x80000100u);
      for (int entry = 0; entry < 128; ++entry) model.apb_write(reg::kTableIrBase + 4 * entry, 4095);
    }
    model.apb_write(reg::kCtrl, 3);
  };
  RawFrame frame = flat_frame(64, 16, 0);
  for (size_t i = 0; i < frame.raw[0].size(); ++i) {
    frame.raw[0][i] = uint16_t((i * 997) % 4096);
    frame.raw[1][i] = uint16_t(frame.raw[0][i] / 8);
    frame.raw[2][i] = uint16_t(frame.raw[0][i] / 64);
  }
  Model plain, loaded, reserved;
  setup(plain, false, 0);
  setup(loaded, true, 0x0F00);
  setup(reserved, true, 0x0F03);
  FrameResult a = plain.run_frame(frame);
  for (Model* model : {&loaded, &reserved}) {
    FrameResult b = model->run_frame(frame);
    check(a.y == b.y && a.u == b.u && a.v == b.v && a.crc_y == b.crc_y && a.crc_uv == b.crc_uv, "Bayer output unchanged");
    check(a.demosaic_ir == b.demosaic_ir && b.ir.empty() && b.crc_ir == 0 && !b.stamp.ir_plane,
          "no IR estimate or plane in Bayer frames");
  }
  check(reserved.apb_read(reg::kShadowBase + 4 * kCwPattern) == 0x0F03, "PATTERN code 3 reads back as written");

  // STAGGER.cfa alone now leaves the next frame without history
  plain.apb_write(reg::kShadowBase + 4 * kCwStagger, 1u << 16);
  plain.apb_write(reg::kCtrl, 3);
  Stamp stamp;
  plain.frame_start(&stamp);
  check(stamp.no_history, "a change of STAGGER.cfa leaves the frame without history");
}

// PATTERN for the no-history rule: code 3 as Bayer, phase bit 3 of a 2x2 setting as 0
static void test_rgbir_pattern_history() {
  const struct {
    uint32_t from, to;
    bool lost;
    const char* what;
  } cases[] = {
      {pattern_word(0, 0), pattern_word(0, 0), false, "no change"},
      {pattern_word(0, 0), pattern_word(3, 0), false, "code 0 to 3"},
      {pattern_word(3, 4), pattern_word(0, 4), false, "code 3 to 0"},
      {pattern_word(1, 2), pattern_word(1, 10), false, "2x2 phase bit 3 set"},
      {pattern_word(1, 13), pattern_word(1, 5), false, "2x2 phase bit 3 cleared"},
      {pattern_word(1, 2), pattern_word(1, 3), true, "2x2 phase bit 0"},
      {pattern_word(2, 2), pattern_word(2, 10), true, "4x4 phase bit 3"},
      {pattern_word(0, 0), pattern_word(1, 0), true, "Bayer to 2x2"},
      {pattern_word(3, 0), pattern_word(2, 0), true, "code 3 to 4x4"},
      {pattern_word(1, 8), pattern_word(2, 8), true, "2x2 to 4x4"},
      {pattern_word(0, 0), pattern_word(0, 5), true, "Bayer phase"},
  };
  for (const auto& entry : cases) {
    Model model;
    model.finish_init();
    write_frame_size(model, 64, 16);
    model.apb_write(reg::kShadowBase + 4 * kCwPattern, entry.from);
    model.apb_write(reg::kCtrl, 3);
    RawFrame frame = flat_frame(64, 16, 600);
    check(model.run_frame(frame).stamp.no_history, std::string(entry.what) + ": first frame");
    model.apb_write(reg::kShadowBase + 4 * kCwPattern, entry.to);
    model.apb_write(reg::kCtrl, 3);
    FrameResult result = model.run_frame(frame);
    check(model.active().word[kCwPattern] == entry.to, std::string(entry.what) + ": commit taken");
    check(result.stamp.no_history == entry.lost,
          std::string(entry.what) + (entry.lost ? ": history lost" : ": history kept"));
  }
}

static void test_rgbir_accuracy() {
  const int width = 1024, height = 64;
  for (int pattern : {int(kPatternRgbIr2), int(kPatternRgbIr4)}) {
    Model model;
    model.finish_init();
    write_frame_size(model, width, height);
    model.apb_write(reg::kShadowBase + 4 * 13, 0x0400 | (0x1000u << 16));  // 4x and 16x
    model.apb_write(reg::kShadowBase + 4 * 14, 3000 | (0x0040u << 16));
    model.apb_write(reg::kShadowBase + 4 * 15, 3000 | (0x0040u << 16));
    model.apb_write(reg::kShadowBase + 4 * 12, 0x80000606);                // cells of 64
    model.apb_write(reg::kShadowBase + 4 * 17, 1);
    model.apb_write(reg::kShadowBase + 4 * 25, 1);
    model.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern_word(pattern, 3));
    model.apb_write(reg::kShadowBase + 4 * kCwCcmIr0, 0xFC00FC00u);         // -0.25
    model.apb_write(reg::kShadowBase + 4 * kCwCcmIr1, 0x0000FC00u);
    model.apb_write(reg::kShadowBase + 4 * kCwIrPlane, 0x80000000u | 1024);
    for (int i = 0; i < 1156; ++i) model.apb_write(reg::kTableLscBase + 4 * i, 0x400 + (i * 37) % 200);
    for (int i = 0; i < 16; ++i) model.apb_write(reg::kTableSdnBase + 4 * i, 64);
    model.apb_write(reg::kCtrl, 3);

    // IR sites see 0.6 of the scene
    RawFrame frame;
    frame.width = width;
    frame.height = height;
    std::mt19937 random(7);
    for (auto& plane : frame.raw) plane.resize(size_t(width) * height);
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        double scene = 2.0 + 60000.0 * std::pow((x + 1.0) / width, 3.0) * (1 + 0.3 * std::sin(0.3 * y));
        if (site_channel(pattern, 3, 0, x, y) == kChannelIr) scene *= 0.6;
        const double ratio[3] = {1, 4, 16};
        for (int e = 0; e < 3; ++e) {
          double code = scene / ratio[e] + (random() % 5) - 2.0;
          frame.raw[e][y * width + x] = uint16_t(std::clamp(code, 0.0, 4095.0));
        }
      }
    }

    FrameResult result = model.run_frame(frame);
    DoubleResult reference = model.run_double(frame);
    double psnr_y = psnr10(reference.y, result.y);
    double psnr_u = psnr10(reference.u, result.u);
    double psnr_v = psnr10(reference.v, result.v);
    double psnr_ir = psnr10(reference.ir, result.ir);
    std::printf("     %s: PSNR Y %.2f dB, U %.2f dB, V %.2f dB, IR %.2f dB\n",
                pattern == kPatternRgbIr2 ? "2x2" : "4x4", psnr_y, psnr_u, psnr_v, psnr_ir);
    check(reference.ir.size() == result.ir.size() && !result.ir.empty(), "double IR plane");
    check(psnr_y >= 48 && psnr_u >= 48 && psnr_v >= 48 && psnr_ir >= 48, "PSNR target, IR plane included");
  }
}

// Random RGB-IR settings with flips in the line stores stay in range
static void test_rgbir_random() {
  std::mt19937 random(13);
  auto pick = [&](uint32_t limit) { return uint32_t(random() % limit); };
  for (int trial = 0; trial < 24; ++trial) {
    int width = 64 + 16 * pick(5), height = 16 + 2 * pick(9);
    int pattern = 1 + trial % 2, phase = int(pick(16));
    Model model;
    model.finish_init();
    write_frame_size(model, width, height);
    model.apb_write(reg::kShadowBase + 4 * kCwStagger, pick(4) << 16);
    model.apb_write(reg::kShadowBase + 4 * kCwPattern, pattern_word(pattern, phase));
    model.apb_write(reg::kShadowBase + 4 * kCwDpc, 0x80000000u | pick(400));
    model.apb_write(reg::kShadowBase + 4 * kCwSdnCtrl, 1);
    model.apb_write(reg::kShadowBase + 4 * kCwToneCtrl, pick(2));
    model.apb_write(reg::kShadowBase + 4 * kCwCcmIr0, random());
    model.apb_write(reg::kShadowBase + 4 * kCwCcmIr1, random());
    model.apb_write(reg::kShadowBase + 4 * kCwIrPlane, 0x80000000u | 256);
    for (int i = 0; i < 4; ++i) model.apb_write(reg::kShadowBase + 4 * (3 + i), pick(100) | (pick(100) << 16));
    for (int i = 0; i < 16; ++i) model.apb_write(reg::kTableSdnBase + 4 * i, pick(200));
    for (int i = 0; i < 128; ++i) model.apb_write(reg::kTableIrBase + 4 * i, pick(4096));
    model.apb_write(reg::kCtrl, 3);

    RawFrame frame = flat_frame(width, height, 0);
    for (auto& plane : frame.raw) {
      for (auto& code : plane) code = uint16_t(pick(4096));
    }
    Injection injection;
    for (int k = 0; k < 60; ++k) {
      WordFlip flip;
      flip.row = int(pick(height));
      flip.col = int(pick(width));
      flip.mask = 3u << pick(23);
      flip.from_row = flip.row + 1 + int(pick(3));
      (k % 3 == 0 ? injection.tnr_store : k % 3 == 1 ? injection.sdn_store : injection.dms_store).push_back(flip);
    }
    Stamp stamp;
    model.frame_start(&stamp);
    FrameResult result = model.process(stamp, frame, injection);
    model.frame_passed_last_unit();
    model.frame_done();

    bool ok = true;
    for (size_t i = 0; i < result.demosaic.size(); ++i) {
      ok &= result.demosaic[i].r <= kLinMax && result.demosaic[i].g <= kLinMax && result.demosaic[i].b <= kLinMax;
      ok &= result.demosaic_ir[i] <= kLinMax && result.ccm[i].g <= kLinMax && result.y[i] <= 1023;
    }
    ok &= result.ir.size() == size_t(width / 2) * (height / 2);
    for (uint16_t sample : result.ir) ok &= sample <= 1023;
    std::vector<uint8_t> bytes;
    for (const ByteRow& row : result.ir_rows()) bytes.insert(bytes.end(), row.bytes.begin(), row.bytes.end());
    ok &= bytes.size() == 2 * result.ir.size() && result.crc_ir == crc32_ieee(bytes.data(), bytes.size());
    ok &= model.apb_read(reg::kCrcIr) == result.crc_ir;
    check(ok, "ranges and IR plane in trial " + std::to_string(trial));
  }
}

int main() {
  run("hdr sample format", test_sample_format);
  run("hdr rounding", test_rounding);
  run("sec-ded codes", test_secded);
  run("pool word", test_pair_word);
  run("protected word", test_protected_word);
  run("reference word", test_reference_word);
  run("identity configuration", test_identity);
  run("colour-flat demosaic", test_colour_flat);
  run("tables and tone curve", test_tables_and_tone);
  run("front end and merge", test_front_end_and_merge);
  run("output layout", test_output_layout);
  run("chroma and stores", test_chroma_and_stores);
  run("merge dark pixels and blend", test_merge_dark_and_blend);
  run("line store", test_line_store);
  run("line store taps", test_line_store_taps);
  run("random configurations", test_random_configurations);
  run("register model", test_registers);
  run("temporal denoise", test_temporal);
  run("accuracy and speed", test_accuracy_and_speed);
  run("signatures", test_signatures);
  run("statistics and zone gains", test_statistics);
  run("local tone mapping", test_local_tone);
  run("camera windows, commits, results and log", test_camera_registers);
  run("camera reference buffers and history", test_camera_history);
  run("camera zone gains", test_camera_zone_gains);
  run("camera abort with both in flight", test_camera_abort_both);
  run("rest scrub", test_rest_scrub);
  run("four-exposure settings", test_four_exposure_config);
  run("four-exposure weights", test_four_exposure_weights);
  run("four-exposure frames", test_four_exposure_frames);
  run("four-exposure history and zone grid", test_four_exposure_history);
  run("four-exposure line order", test_line_order);
  run("RGB-IR site channels", test_rgbir_channels);
  run("RGB-IR channel-flat frames", test_rgbir_flat);
  run("RGB-IR demosaic rules", test_rgbir_rules);
  run("RGB-IR front end", test_rgbir_front_end);
  run("RGB-IR spatial denoiser and line store", test_rgbir_sdn_and_store);
  run("RGB-IR IR plane and CRC_IR", test_rgbir_plane);
  run("RGB-IR words in Bayer frames", test_rgbir_bayer_unchanged);
  run("RGB-IR PATTERN and the no-history rule", test_rgbir_pattern_history);
  run("RGB-IR random settings and store flips", test_rgbir_random);
  run("RGB-IR accuracy against the double model", test_rgbir_accuracy);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
