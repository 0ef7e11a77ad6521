#include <algorithm>

#include "da_model.h"
#include "da_model_internal.h"

namespace da {

namespace {

constexpr int kBurstWords = 64;  // 256 bytes

}  // namespace

// SWEEP RULE
// Camera c's accepted start sweeps the other camera r when c's previous
// accepted frame since reset, enable or abort was also c's and r had a frame
// before it, r's active set has the temporal denoiser on, no commit of r is
// pending and r's read buffer carries no write error.
bool Model::sweep_due(int camera) const {
  int rest = camera ^ 1;
  const Camera& resting = camera_[rest];
  if (previous_camera_ != camera || !camera_seen_[rest]) return false;
  if (!(resting.active.word[kCwTnrCtrl] & 1)) return false;
  if (resting.commit_pending) return false;
  return !resting.reference[resting.ref_select ^ 1].write_error;
}

// SWEEP
// Rows in address order, each row in bursts of 64 words. A word counts as
// corrected where a code corrected it and neither code failed, and is then
// written back encoded afresh. Every other word stays as read.
Sweep Model::run_sweep(int rest) {
  Camera& resting = camera_[rest];
  Cfg cfg = decode_config(resting.active);
  Sweep sweep;
  sweep.camera = rest;
  sweep.buffer = resting.ref_select ^ 1;
  sweep.width = cfg.width;
  sweep.height = cfg.height;
  sweep.base = cfg.ref_base[sweep.buffer];
  sweep.stride = cfg.ref_stride;

  ReferenceFrame& image = resting.reference[sweep.buffer];
  bool known = image.width == cfg.width && image.height == cfg.height &&
               image.words.size() == size_t(cfg.width) * cfg.height;

  for (int row = 0; row < cfg.height; ++row) {
    for (int first = 0, burst = 0; first < cfg.width; first += kBurstWords, ++burst) {
      ScrubBurst scrub;
      scrub.row = row;
      scrub.first = first;
      scrub.words = std::min(kBurstWords, cfg.width - first);
      scrub.address = sweep.base + uint64_t(row) * sweep.stride + 4ull * uint64_t(first);
      auto& errors = resting.scrub_read_errors;
      auto error = std::find(errors.begin(), errors.end(), std::make_pair(row, burst));
      if (error != errors.end()) {
        errors.erase(error);
        scrub.read_error = true;
        ++sweep.read_errors;
        sweep.bursts.push_back(scrub);
        continue;
      }
      if (known) {
        scrub.data.resize(scrub.words);
        for (int word = 0; word < scrub.words; ++word) {
          uint32_t& stored = image.words[size_t(row) * cfg.width + first + word];
          RefDecode decoded = ref_decode(stored);
          scrub.data[word] = stored;
          if (!decoded.corrected || decoded.broken || decoded.flagged) continue;
          stored = ref_encode(decoded.prot.sample, decoded.history);
          scrub.data[word] = stored;
          scrub.strobes |= uint64_t(1) << word;
          ++sweep.corrected;
        }
      }
      scrub.written = scrub.strobes != 0;
      sweep.write_bursts += scrub.written;
      sweep.bursts.push_back(scrub);
    }
  }
  return sweep;
}

bool Model::scrubbing(int camera) const {
  for (const Flight& flight : in_flight_) {
    if (flight.sweeps && flight.sweep.camera == camera) return true;
  }
  return false;
}

// DRAM FLIPS AND SCRUB ERRORS
void Model::land_reference_flip(int camera, int buffer, int row, int col, uint32_t mask) {
  ReferenceFrame& image = camera_[camera].reference[buffer & 1];
  if (row < 0 || row >= image.height || col < 0 || col >= image.width) return;
  size_t index = size_t(row) * image.width + col;
  if (index < image.words.size()) image.words[index] ^= mask;
}

void Model::arm_scrub_read_error(int camera, int row, int burst) {
  camera_[camera].scrub_read_errors.push_back({row, burst});
}

void Model::scrub_write_error(int camera, uint32_t bursts, int buffer) {
  Camera& resting = camera_[camera];
  resting.reference[buffer < 0 ? resting.ref_select ^ 1 : buffer & 1].write_error = true;
  resting.scrub_count[kScrubWriteError] += bursts;
  err_status_ |= 1u << kCauseScrubWrite;
}

}  // namespace da
