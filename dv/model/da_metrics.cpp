#include <cmath>
#include <limits>

#include "da_model.h"

namespace da {

RedStats red(const std::vector<double>& reference, const std::vector<double>& measured,
             const std::vector<uint8_t>& mask) {
  RedStats stats;
  double sum = 0;
  for (size_t i = 0; i < reference.size() && i < measured.size(); ++i) {
    if (!mask.empty() && !mask[i]) continue;
    double error;
    if (reference[i] == 0) {
      ++stats.zero_ref;
      error = measured[i] == 0 ? 0.0 : 100.0;
    } else {
      error = std::fabs((reference[i] - measured[i]) / reference[i]) * 100.0;
    }
    sum += error;
    if (error > stats.max_red) stats.max_red = error;
    ++stats.count;
  }
  if (stats.count) stats.mred = sum / stats.count;
  return stats;
}

namespace {

double psnr_from_sse(double sse, size_t count) {
  if (count == 0) return 0;
  if (sse == 0) return std::numeric_limits<double>::infinity();
  double mse = sse / count;
  return 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

}  // namespace

double psnr10(const std::vector<double>& reference, const std::vector<uint16_t>& measured) {
  double sse = 0;
  size_t count = std::min(reference.size(), measured.size());
  for (size_t i = 0; i < count; ++i) {
    double error = reference[i] - measured[i];
    sse += error * error;
  }
  return psnr_from_sse(sse, count);
}

double psnr10(const std::vector<uint16_t>& reference, const std::vector<uint16_t>& measured) {
  double sse = 0;
  size_t count = std::min(reference.size(), measured.size());
  for (size_t i = 0; i < count; ++i) {
    double error = double(reference[i]) - measured[i];
    sse += error * error;
  }
  return psnr_from_sse(sse, count);
}

}  // namespace da
