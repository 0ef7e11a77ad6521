#include "da_model.h"
#include "da_model_internal.h"

namespace da {

// SHADOW FIELDS
namespace {

constexpr uint32_t kFieldMask[kCfgWords] = {
    0x0FFF0FFF,  // FRAME_SIZE
    0x1F031F1F,  // STAGGER
    0x0000FFFF,  // GAP_LIMIT
    0x0FFF0FFF, 0x0FFF0FFF, 0x0FFF0FFF, 0x0FFF0FFF, 0x0FFF0FFF, 0x0FFF0FFF,
    0x0FFF0FFF,  // WHITE_01
    0x00000FFF,  // WHITE_2
    0x80000FFF,  // DPC
    0x80000707,  // LSC
    0xFFFFFFFF,  // MERGE_RATIO
    0xFFFF0FFF, 0xFFFF0FFF,
    0x00000001,  // MERGE_CTRL
    0x00000001,  // SDN_CTRL
    0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0x0000FFFF,
    0xFFFFFFFF, 0x0000FFFF,
    0x00000003,  // TONE_CTRL
    0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0x0000FFFF,
    0x03FF03FF, 0x000003FF,
    0xFFFFFFFF, 0x000000FF, 0xFFFFFFFF, 0x000000FF,
    0xFFFFFFFF,  // STRIDE
    0x00000701,  // TNR_CTRL
    0xFFFFFFFF,  // TNR_RAMP
    0xFFFFFF00, 0x000000FF, 0xFFFFFF00, 0x000000FF,
    0x0000FF00,  // REF_STRIDE
    0x00000303,  // TONE_GRID
    0x00000FFF,  // LTM_TARGET
    0x0FFF0FFF,  // LTM_LIMIT
    0x0000FFFF,  // STATS_AWB
    0x00000007,  // EXPOSURES
    0x0000FFFF,  // MERGE_RATIO3
    0x0FFF0FFF, 0x0FFF0FFF,
    0x00000FFF,  // WHITE_3
    0xFFFF0FFF,  // MERGE_KNEE2
    0x00000F03,  // PATTERN
    0xFFFFFFFF, 0x0000FFFF,
    0xFFFFFFFF, 0x000000FF,
    0x8000FFFF,  // IR_PLANE
};

// A commit that changes one of these leaves the frame without history
constexpr int kHistoryWords[] = {kCwFrameSize, kCwRefBase0Lo, kCwRefBase0Hi, kCwRefBase1Lo,
                                 kCwRefBase1Hi, kCwRefStride};

constexpr uint32_t kStaggerCfaMask = 0x00030000;

// PATTERN compares as decoded, code 3 as Bayer and a 2x2 phase without bit 3
bool pattern_changed(const Config& shadow, const Config& active) {
  const Cfg next = decode_config(shadow), current = decode_config(active);
  return next.pattern != current.pattern || next.phase != current.phase;
}

constexpr uint32_t kIdValue = 0xDA150002;
constexpr uint32_t kIrqEnableMask = 0x1FFFFF;

struct Window {
  uint32_t base;
  int entries;
  uint32_t mask;
};

constexpr Window kWindow[kTables] = {
    {reg::kTableLscBase, kLscEntries, 0xFFF},
    {reg::kTableGhostBase, kGhostEntries, 0xFFFF},
    {reg::kTableSdnBase, kSdnEntries, 0xFF},
    {reg::kTableToneBase, kToneEntries, 0xFFF},
    {reg::kTableNoiseBase, kNoiseEntries, 0xFFFF},
    {reg::kTableIrBase, kToneEntries, 0xFFF},
};

std::vector<uint16_t>& table_of(Tables& tables, int table) {
  switch (table) {
    case kTableLsc: return tables.lsc;
    case kTableGhost: return tables.ghost;
    case kTableSdn: return tables.sdn;
    case kTableTone: return tables.tone;
    case kTableNoise: return tables.noise;
    default: return tables.ir;
  }
}

const std::vector<uint16_t>& table_of(const Tables& tables, int table) {
  return table_of(const_cast<Tables&>(tables), table);
}

// Table and entry of an address in a window, or false
bool find_entry(uint32_t addr, int* table, int* entry) {
  for (int t = 0; t < kTables; ++t) {
    if (addr >= kWindow[t].base && addr < kWindow[t].base + 4u * kWindow[t].entries) {
      *table = t;
      *entry = (addr - kWindow[t].base) / 4;
      return true;
    }
  }
  return false;
}

}  // namespace

uint32_t shadow_field_mask(int word) { return kFieldMask[word]; }

// RESET
Model::Model() { reset(); }

void Model::reset() {
  for (Camera& camera : camera_) {
    camera = Camera{};
    camera.shadow = reset_config();
    camera.active = camera.shadow;
    camera.bank[0] = default_tables();
    camera.bank[1] = default_tables();
  }
  context_[0] = reset_config();
  context_[1] = reset_config();
  context_index_ = 1;
  frames_accepted_ = 0;

  init_done_ = false;
  enable_ = false;
  ctrl_enable_bit_ = false;
  aborting_ = false;
  in_flight_.clear();
  dropped_.clear();
  newest_stamp_ = Stamp{};
  if (sweep_listener_) sweep_listener_(nullptr);

  irq_enable_ = kFatalCauses;
  watchdog_ = 0x02000000;
  abort_limit_ = 0x00010000;
  bus_timeout_ = 4096;
  err_status_ = 0;
  err_cause_ = 0;
  err_frame_ = 0;
  err_line_ = 0;
  for (auto& value : counter_) value = 0;

  previous_camera_ = -1;
  for (bool& seen : camera_seen_) seen = false;
  newest_sweep_ = Sweep{};
  newest_sweep_valid_ = false;
}

void Model::finish_init() {
  init_done_ = true;
  if (ctrl_enable_bit_ && !aborting_ && !enable_) {
    enable_ = true;
    lose_history();
  }
}

// Reset, enable and abort leave the next frame of every camera without
// history and with unity zone gains.
// The camera order of the sweep rule starts again at the same points.
void Model::lose_history() {
  for (Camera& camera : camera_) {
    camera.no_history_next = true;
    camera.ltm_built = false;
  }
  previous_camera_ = -1;
  for (bool& seen : camera_seen_) seen = false;
}

// APB
bool Model::busy(int camera) const {
  if (camera_[camera].commit_pending) return true;
  for (const Flight& flight : in_flight_) {
    if (flight.stamp.camera == camera && flight.took_commit && !flight.passed) return true;
  }
  return false;
}

int Model::oldest_camera() const { return in_flight_.empty() ? 0 : in_flight_.front().stamp.camera; }

bool Model::apb_write(uint32_t addr, uint32_t data) {
  addr &= reg::kAddressMask;
  int window = static_cast<int>(addr / reg::kCameraWindow);
  addr %= reg::kCameraWindow;
  Camera& camera = camera_[window];
  bool global = window == 0;

  if (addr == reg::kCtrl) {
    if (global) set_enable(data & 1);
    if (data & 2) camera.commit_pending = true;
    return true;
  }
  if (global && addr == reg::kIrqEnable) {
    irq_enable_ = data & kIrqEnableMask;
    return true;
  }
  if (global && addr == reg::kWatchdog) {
    watchdog_ = data;
    return true;
  }
  if (global && addr == reg::kAbortLimit) {
    abort_limit_ = data;
    return true;
  }
  if (global && addr == reg::kBusTimeout) {
    bus_timeout_ = data & 0xFFFF;
    return true;
  }
  if (global && addr == reg::kErrStatus) {
    bool fatal_before = err_status_ & kFatalCauses;
    err_status_ &= ~data;
    if (fatal_before && !(err_status_ & kFatalCauses)) err_cause_ &= ~(1u << 31);
    return true;
  }
  if (global && addr >= reg::kCounterBase && addr < reg::kCounterBase + 4 * reg::kCounters) {
    counter_[(addr - reg::kCounterBase) / 4] = 0;
    return true;
  }
  if (addr >= reg::kScrubBase && addr < reg::kScrubBase + 4 * reg::kScrubCounters) {
    camera.scrub_count[(addr - reg::kScrubBase) / 4] = 0;
    return true;
  }

  if (addr >= reg::kShadowBase && addr < reg::kShadowBase + 4 * kCfgWords) {
    if (busy(window)) return false;
    int word = (addr - reg::kShadowBase) / 4;
    camera.shadow.word[word] = data & kFieldMask[word];
    return true;
  }

  int table = 0, entry = 0;
  if (find_entry(addr, &table, &entry)) {
    if (busy(window)) return false;
    int shadow_bank = camera.active_bank[table] ^ 1;
    table_of(camera.bank[shadow_bank], table)[entry] = data & kWindow[table].mask;
    camera.table_written[table] = true;
    return true;
  }
  return true;
}

uint32_t Model::apb_read(uint32_t addr) const {
  addr &= reg::kAddressMask;
  int window = static_cast<int>(addr / reg::kCameraWindow);
  addr %= reg::kCameraWindow;
  const Camera& camera = camera_[window];
  bool global = window == 0;

  switch (addr) {
    case reg::kCtrl:
      return (global && ctrl_enable_bit_ ? 1u : 0u) | (camera.commit_pending ? 2u : 0u);
    case reg::kStatus: {
      uint32_t value = (busy(window) ? 2u : 0u) | (camera.results_valid ? reg::kStatusResultsValid : 0u) |
                       (scrubbing(window) ? reg::kStatusScrubbing : 0u);
      if (!global) return value;
      uint32_t flights = in_flight_.size();
      bool idle = flights == 0 && !aborting_;
      return value | (idle ? 1u : 0u) | (init_done_ ? 4u : 0u) | (aborting_ ? 8u : 0u) | (flights << 4);
    }
    case reg::kResultFrame: return camera.result_frame;
    case reg::kCrcY: return camera.result_crc_y;
    case reg::kCrcUv: return camera.result_crc_uv;
    case reg::kCrcIr: return camera.result_crc_ir;
    default: break;
  }
  if (addr >= reg::kScrubBase && addr < reg::kScrubBase + 4 * reg::kScrubCounters) {
    return camera.scrub_count[(addr - reg::kScrubBase) / 4];
  }
  if (global) {
    switch (addr) {
      case reg::kId: return kIdValue;
      case reg::kWatchdog: return watchdog_;
      case reg::kAbortLimit: return abort_limit_;
      case reg::kBusTimeout: return bus_timeout_;
      case reg::kIrqEnable: return irq_enable_;
      case reg::kErrStatus: return err_status_;
      case reg::kErrCause: return err_cause_;
      case reg::kErrFrame: return err_frame_;
      case reg::kErrLine: return err_line_;
      default: break;
    }
    if (addr >= reg::kCounterBase && addr < reg::kCounterBase + 4 * reg::kCounters) {
      return counter_[(addr - reg::kCounterBase) / 4];
    }
  }

  if (addr >= reg::kShadowBase && addr < reg::kShadowBase + 4 * kCfgWords) {
    return camera.shadow.word[(addr - reg::kShadowBase) / 4];
  }
  int table = 0, entry = 0;
  if (find_entry(addr, &table, &entry)) {
    int shadow_bank = camera.active_bank[table] ^ 1;
    return table_of(camera.bank[shadow_bank], table)[entry];
  }
  if (addr >= reg::kHistBase && addr < reg::kHistBase + 4 * kHistBins) {
    return camera.result_stats.hist[(addr - reg::kHistBase) / 4];
  }
  if (addr >= reg::kZonesBase && addr < reg::kZonesBase + 4 * kZones * kZoneWords) {
    return camera.result_stats.zones[(addr - reg::kZonesBase) / 4];
  }
  return 0;
}

bool Model::irq() const { return (err_status_ & irq_enable_) != 0; }

// ENABLE
// The enable bit counts frame starts during an abort, the effective enable
// lets the aligner accept them. A stop is a 1 to 0 write of the bit.
void Model::set_enable(bool enable) {
  bool was_set = ctrl_enable_bit_;
  ctrl_enable_bit_ = enable;

  if (!enable) {
    enable_ = false;
    if (was_set && !aborting_) start_abort();
    return;
  }
  if (enable_ || aborting_ || !init_done_) return;
  enable_ = true;
  lose_history();
}

// FRAME SEQUENCE
bool Model::frame_start(int camera_index, Stamp* stamp) {
  if (aborting_) {
    if (!ctrl_enable_bit_) return false;
    count(kCntFrameStart);
    Flight flight;
    flight.stamp.camera = static_cast<uint8_t>(camera_index);
    flight.dropped = true;
    dropped_.push_back(flight);
    return false;
  }
  if (!enable_) return false;
  count(kCntFrameStart);

  Camera& camera = camera_[camera_index];
  context_index_ ^= 1;
  Flight flight;

  // The sweep takes the resting camera's state at this start
  newest_sweep_valid_ = false;
  if (sweep_due(camera_index)) {
    Camera& resting = camera_[camera_index ^ 1];
    flight.sweeps = true;
    flight.unswept = resting.reference[resting.ref_select ^ 1].words;
    flight.sweep = run_sweep(camera_index ^ 1);
    newest_sweep_ = flight.sweep;
    newest_sweep_valid_ = true;
    ++sweeps_started_;
    if (sweep_listener_) sweep_listener_(&flight.sweep);
  }
  previous_camera_ = camera_index;
  camera_seen_[camera_index] = true;

  bool history_lost = false;
  if (camera.commit_pending) {
    for (int word : kHistoryWords) history_lost |= camera.shadow.word[word] != camera.active.word[word];
    history_lost |= (camera.shadow.word[kCwTnrCtrl] ^ camera.active.word[kCwTnrCtrl]) & 1;
    history_lost |= (camera.shadow.word[kCwStagger] ^ camera.active.word[kCwStagger]) & kStaggerCfaMask;
    history_lost |= pattern_changed(camera.shadow, camera.active);
    camera.active = camera.shadow;
    for (int t = 0; t < kTables; ++t) {
      if (camera.table_written[t]) camera.active_bank[t] ^= 1;
      camera.table_written[t] = false;
    }
    camera.commit_pending = false;
    flight.took_commit = true;
  }
  context_[context_index_] = camera.active;

  flight.stamp.camera = static_cast<uint8_t>(camera_index);
  flight.stamp.tag = frames_accepted_ & 15;
  flight.stamp.ctx = context_index_;
  for (int t = 0; t < kTables; ++t) flight.stamp.bank[t] = camera.active_bank[t];
  flight.stamp.ref_write = camera.ref_select;
  flight.stamp.ref_read = camera.ref_select ^ 1;
  camera.ref_select ^= 1;
  flight.stamp.no_history = camera.no_history_next || history_lost;
  flight.stamp.ir_plane = ir_plane_of(camera.active);
  camera.no_history_next = false;
  flight.number = frames_accepted_;
  ++frames_accepted_;

  in_flight_.push_back(flight);
  newest_stamp_ = flight.stamp;
  if (stamp) *stamp = flight.stamp;
  return true;
}

void Model::frame_passed_last_unit() {
  for (Flight& flight : in_flight_) {
    if (!flight.passed) {
      flight.passed = true;
      return;
    }
  }
}

void Model::frame_done() {
  if (in_flight_.empty()) return;
  Flight& flight = in_flight_.front();
  Camera& camera = camera_[flight.stamp.camera];
  camera.results_valid = true;
  camera.results_known = flight.processed;
  camera.result_frame = flight.number;
  if (flight.processed) {
    camera.result_crc_y = flight.crc_y;
    camera.result_crc_uv = flight.crc_uv;
    camera.result_crc_ir = flight.crc_ir;
    camera.result_stats = flight.stats;
  }
  if (flight.sweeps) {
    uint32_t* scrub = camera_[flight.sweep.camera].scrub_count;
    scrub[kScrubCorrected] += flight.sweep.corrected;
    scrub[kScrubSweeps] += 1;
    scrub[kScrubReadError] += flight.sweep.read_errors;
    if (flight.sweep.read_errors) err_status_ |= 1u << kCauseScrubRead;
  }
  in_flight_.pop_front();
  count(kCntFrameDone);
}

bool Model::uses_reference(const Stamp& stamp) const {
  const ReferenceFrame& previous = camera_[stamp.camera].reference[stamp.ref_read & 1];
  return (context_[stamp.ctx].word[kCwTnrCtrl] & 1) && !stamp.no_history && previous.written &&
         !previous.write_error;
}

FrameResult Model::process(const Stamp& stamp, const RawFrame& frame,
                           const Injection& injection) {
  Camera& camera = camera_[stamp.camera];
  const ReferenceFrame* read = uses_reference(stamp) ? &camera.reference[stamp.ref_read & 1] : nullptr;

  // Local tone mapping takes the gains of the camera's previous frame only
  // where that frame built them under the same frame size and grid
  const Config& config = context_[stamp.ctx];
  bool ltm_active = (config.word[kCwToneCtrl] & 2) && camera.ltm_built &&
                    config.word[kCwFrameSize] == camera.ltm_frame_size &&
                    config.word[kCwToneGrid] == camera.ltm_tone_grid;
  FrameResult result = compute(config, tables_for(stamp), stamp, frame, injection, read,
                               ltm_active ? &camera.ltm_next : nullptr, rules_);
  Cfg cfg = decode_config(config);
  for (int zy = 0; zy < cfg.zones_y; ++zy) {
    for (int zx = 0; zx < cfg.zones_x; ++zx) camera.ltm_next[16 * zy + zx] = result.zone_gain[16 * zy + zx];
  }
  camera.ltm_built = true;
  camera.ltm_frame_size = config.word[kCwFrameSize];
  camera.ltm_tone_grid = config.word[kCwToneGrid];

  for (Flight& flight : in_flight_) {
    if (flight.processed || flight.stamp.tag != stamp.tag || flight.stamp.ctx != stamp.ctx ||
        flight.stamp.camera != stamp.camera) {
      continue;
    }
    flight.processed = true;
    flight.stats = result.stats;
    flight.crc_y = result.crc_y;
    flight.crc_uv = result.crc_uv;
    flight.crc_ir = result.crc_ir;
    break;
  }

  if (result.writes_reference) {
    ReferenceFrame& written = camera.reference[stamp.ref_write & 1];
    written.width = result.width;
    written.height = result.height;
    written.words = result.reference;
    written.value.clear();
    written.written = true;
    written.write_error = false;
  }

  for (int i = kCntAlignCorrected; i < reg::kCounters; ++i) {
    if (result.events.count[i]) count(Counter(i), result.events.count[i]);
  }
  const Events& events = result.events;
  if (events.count[kCntAlignCorrected] || events.count[kCntFeCorrected] ||
      events.count[kCntTnrCorrected] || events.count[kCntSdnCorrected] ||
      events.count[kCntDmsCorrected] || events.count[kCntChromaCorrected] ||
      events.count[kCntBufferCorrected] || events.count[kCntRefCorrected]) {
    err_status_ |= 1u << kCausePixelCorrected;
  }
  if (events.count[kCntAlignUncorrectable] || events.count[kCntFeUncorrectable] ||
      events.count[kCntTnrConcealed] || events.count[kCntTnrInvalid] ||
      events.count[kCntSdnConcealed] || events.count[kCntSdnInvalid] ||
      events.count[kCntDmsConcealed] || events.count[kCntDmsInvalid] ||
      events.count[kCntChromaUncorrectable] || events.count[kCntRefFlagged]) {
    err_status_ |= 1u << kCausePixelLost;
  }
  if (events.count[kCntRefReadError]) err_status_ |= 1u << kCauseRefRead;
  return result;
}

void Model::ref_write_error(const Stamp& stamp, uint32_t bursts) {
  camera_[stamp.camera].reference[stamp.ref_write & 1].write_error = true;
  count(kCntRefWriteError, bursts);
  err_status_ |= 1u << kCauseRefWrite;
}

FrameResult Model::run_frame(int camera, const RawFrame& frame, const Injection& injection) {
  Stamp stamp;
  if (!frame_start(camera, &stamp)) return FrameResult{};
  FrameResult result = process(stamp, frame, injection);
  frame_passed_last_unit();
  frame_done();
  return result;
}

Tables Model::tables_for(const Stamp& stamp) const {
  const Camera& camera = camera_[stamp.camera];
  Tables tables;
  tables.lsc = camera.bank[stamp.bank[kTableLsc]].lsc;
  tables.ghost = camera.bank[stamp.bank[kTableGhost]].ghost;
  tables.sdn = camera.bank[stamp.bank[kTableSdn]].sdn;
  tables.tone = camera.bank[stamp.bank[kTableTone]].tone;
  tables.noise = camera.bank[stamp.bank[kTableNoise]].noise;
  tables.ir = camera.bank[stamp.bank[kTableIr]].ir;
  return tables;
}

DoubleResult Model::run_double(const RawFrame& frame) const {
  return run_double(newest_stamp_, frame);
}

DoubleResult Model::run_double(const Stamp& stamp, const RawFrame& frame) const {
  return compute_double(context_[stamp.ctx], tables_for(stamp), frame);
}

DoubleResult Model::run_double(const FrameResult& fixed, const RawFrame& frame) {
  const Stamp& stamp = fixed.stamp;
  Camera& camera = camera_[stamp.camera];
  const ReferenceFrame* read = fixed.uses_reference ? &camera.reference[stamp.ref_read & 1] : nullptr;
  DoubleResult result = compute_double(context_[stamp.ctx], tables_for(stamp), frame, &fixed, read,
                                       fixed.ltm_active ? &camera.ltm_next_double : nullptr);
  if (fixed.writes_reference) camera.reference[stamp.ref_write & 1].value = result.tnr;
  Cfg cfg = decode_config(context_[stamp.ctx]);
  for (int zy = 0; zy < cfg.zones_y; ++zy) {
    for (int zx = 0; zx < cfg.zones_x; ++zx) {
      camera.ltm_next_double[16 * zy + zx] = result.zone_gain[16 * zy + zx];
    }
  }
  return result;
}

// FAULTS AND ABORT
void Model::count(Counter index, uint32_t amount) { counter_[index] += amount; }

void Model::log_fault(Cause cause, int exposure, int line, int camera) {
  err_status_ |= 1u << cause;
  if (!((kFatalCauses >> cause) & 1)) return;
  if (err_cause_ >> 31) return;
  if (camera < 0) camera = oldest_camera();
  err_cause_ = (1u << 31) | (uint32_t(camera & 1) << 16) | (uint32_t(exposure & 3) << 8) | (cause & 15);
  err_frame_ = frames_accepted_;
  err_line_ = line & 0xFFF;
}

void Model::fault(Cause cause, int exposure, int line, int camera) {
  log_fault(cause, exposure, line, camera);
  if (((kFatalCauses >> cause) & 1) && !aborting_) start_abort();
}

void Model::frame_start_fault(Cause cause, int exposure, int line, int camera) {
  if (aborting_ ? !ctrl_enable_bit_ : !enable_) return;
  count(kCntFrameStart);
  Flight flight;
  flight.dropped = true;
  dropped_.push_back(flight);
  fault(cause, exposure, line, camera);
}

void Model::start_abort() { aborting_ = true; }

void Model::abort_complete() {
  if (!aborting_) return;
  count(kCntFrameAbort, in_flight_.size() + dropped_.size());

  // Aborted sweeps, newest first, so the oldest image is the one kept
  bool swept = false;
  for (auto flight = in_flight_.rbegin(); flight != in_flight_.rend(); ++flight) {
    if (!flight->sweeps) continue;
    camera_[flight->sweep.camera].reference[flight->sweep.buffer].words = flight->unswept;
    swept = true;
  }
  if (swept && sweep_listener_) sweep_listener_(nullptr);
  in_flight_.clear();
  dropped_.clear();
  aborting_ = false;
  lose_history();
  enable_ = ctrl_enable_bit_ && init_done_;
}

// DEFAULTS
Config Model::reset_config() {
  Config config;
  config.word[kCwFrameSize] = 3840 | (2160u << 16);
  config.word[kCwWhite01] = 4095 | (4095u << 16);
  config.word[kCwWhite2] = 4095;
  config.word[kCwMergeRatio] = 0x0100 | (0x0100u << 16);
  config.word[kCwMergeKnee0] = 4095;
  config.word[kCwMergeKnee1] = 4095;
  config.word[kCwCcm0] = 0x1000;
  config.word[kCwCcm0 + 2] = 0x1000;
  config.word[kCwCcm0 + 4] = 0x1000;
  for (int i = 0; i < 5; ++i) config.word[kCwYuv0 + i] = kYuvReset[i];
  config.word[kCwYuvOff0] = 512u << 16;
  config.word[kCwYuvOff1] = 512;
  config.word[kCwStride] = 7680 | (7680u << 16);
  config.word[kCwTnrCtrl] = 4u << 8;
  config.word[kCwTnrRamp] = 32 | (0x0800u << 16);
  config.word[kCwRefStride] = 15360;
  config.word[kCwToneGrid] = 3 | (3u << 8);
  config.word[kCwLtmTarget] = 737;
  config.word[kCwLtmLimit] = 64 | (1024u << 16);
  config.word[kCwStatsAwb] = 65535;
  config.word[kCwExposures] = 3;
  config.word[kCwMergeRatio3] = 0x0100;
  config.word[kCwWhite3] = 4095;
  config.word[kCwMergeKnee2] = 4095;
  config.word[kCwIrPlane] = 3840;
  return config;
}

}  // namespace da
