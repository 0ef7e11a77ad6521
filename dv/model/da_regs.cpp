#include "da_model.h"
#include "da_model_internal.h"

namespace da {

// SHADOW FIELDS
namespace {

constexpr uint32_t kFieldMask[kCfgWords] = {
    0x0FFF0FFF,  // FRAME_SIZE
    0x00031F1F,  // STAGGER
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
};

// A commit that changes one of these leaves the frame without history
constexpr int kHistoryWords[] = {kCwFrameSize, kCwRefBase0Lo, kCwRefBase0Hi, kCwRefBase1Lo,
                                 kCwRefBase1Hi, kCwRefStride};

constexpr uint32_t kIdValue = 0xDA150001;
constexpr uint32_t kIrqEnableMask = 0x3FFFF;
constexpr uint32_t kFatalMask = 0x0FFF;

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
};

std::vector<uint16_t>& table_of(Tables& tables, int table) {
  switch (table) {
    case kTableLsc: return tables.lsc;
    case kTableGhost: return tables.ghost;
    case kTableSdn: return tables.sdn;
    case kTableTone: return tables.tone;
    default: return tables.noise;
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
  shadow_ = reset_config();
  context_[0] = shadow_;
  context_[1] = shadow_;
  bank_[0] = default_tables();
  bank_[1] = default_tables();
  for (int t = 0; t < kTables; ++t) {
    active_bank_[t] = 0;
    table_written_[t] = false;
  }
  context_index_ = 1;
  frames_accepted_ = 0;
  no_history_next_ = true;

  init_done_ = false;
  enable_ = false;
  ctrl_enable_bit_ = false;
  commit_pending_ = false;
  aborting_ = false;
  in_flight_.clear();
  dropped_.clear();
  newest_stamp_ = Stamp{};

  irq_enable_ = 0xFFF;
  watchdog_ = 0x02000000;
  abort_limit_ = 0x00010000;
  bus_timeout_ = 4096;
  err_status_ = 0;
  err_cause_ = 0;
  err_frame_ = 0;
  err_line_ = 0;
  for (auto& value : counter_) value = 0;
  reference_[0] = ReferenceFrame{};
  reference_[1] = ReferenceFrame{};

  ltm_built_ = false;
  ltm_next_.assign(kZones, kUnityGain);
  ltm_next_double_.assign(kZones, 1.0);
  results_valid_ = false;
  results_known_ = true;
  result_frame_ = 0;
  result_crc_y_ = 0;
  result_crc_uv_ = 0;
  result_stats_ = FrameStats{};
}

void Model::finish_init() {
  init_done_ = true;
  if (ctrl_enable_bit_ && !aborting_ && !enable_) {
    enable_ = true;
    no_history_next_ = true;
    ltm_built_ = false;
  }
}

// APB
bool Model::shadow_writable() const { return !busy(); }

bool Model::busy() const {
  if (commit_pending_) return true;
  for (const Flight& flight : in_flight_) {
    if (flight.took_commit && !flight.passed) return true;
  }
  return false;
}

bool Model::apb_write(uint32_t addr, uint32_t data) {
  addr &= 0xFFFC;

  if (addr == reg::kCtrl) {
    set_enable(data & 1);
    if (data & 2) commit_pending_ = true;
    return true;
  }
  if (addr == reg::kIrqEnable) {
    irq_enable_ = data & kIrqEnableMask;
    return true;
  }
  if (addr == reg::kWatchdog) {
    watchdog_ = data;
    return true;
  }
  if (addr == reg::kAbortLimit) {
    abort_limit_ = data;
    return true;
  }
  if (addr == reg::kBusTimeout) {
    bus_timeout_ = data & 0xFFFF;
    return true;
  }
  if (addr == reg::kErrStatus) {
    bool fatal_before = err_status_ & kFatalMask;
    err_status_ &= ~data;
    if (fatal_before && !(err_status_ & kFatalMask)) err_cause_ &= ~(1u << 31);
    return true;
  }
  if (addr >= reg::kCounterBase && addr < reg::kCounterBase + 4 * reg::kCounters) {
    counter_[(addr - reg::kCounterBase) / 4] = 0;
    return true;
  }

  if (addr >= reg::kShadowBase && addr < reg::kShadowBase + 4 * kCfgWords) {
    if (!shadow_writable()) return false;
    int word = (addr - reg::kShadowBase) / 4;
    shadow_.word[word] = data & kFieldMask[word];
    return true;
  }

  int table = 0, entry = 0;
  if (find_entry(addr, &table, &entry)) {
    if (!shadow_writable()) return false;
    int shadow_bank = active_bank_[table] ^ 1;
    table_of(bank_[shadow_bank], table)[entry] = data & kWindow[table].mask;
    table_written_[table] = true;
    return true;
  }
  return true;
}

uint32_t Model::apb_read(uint32_t addr) const {
  addr &= 0xFFFC;

  switch (addr) {
    case reg::kId: return kIdValue;
    case reg::kCtrl: return (ctrl_enable_bit_ ? 1u : 0u) | (commit_pending_ ? 2u : 0u);
    case reg::kStatus: {
      uint32_t flights = in_flight_.size();
      bool idle = flights == 0 && !aborting_;
      return (idle ? 1u : 0u) | (busy() ? 2u : 0u) | (init_done_ ? 4u : 0u) |
             (aborting_ ? 8u : 0u) | (flights << 4) |
             (results_valid_ ? reg::kStatusResultsValid : 0u);
    }
    case reg::kWatchdog: return watchdog_;
    case reg::kAbortLimit: return abort_limit_;
    case reg::kBusTimeout: return bus_timeout_;
    case reg::kResultFrame: return result_frame_;
    case reg::kCrcY: return result_crc_y_;
    case reg::kCrcUv: return result_crc_uv_;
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
  if (addr >= reg::kShadowBase && addr < reg::kShadowBase + 4 * kCfgWords) {
    return shadow_.word[(addr - reg::kShadowBase) / 4];
  }

  int table = 0, entry = 0;
  if (find_entry(addr, &table, &entry)) {
    int shadow_bank = active_bank_[table] ^ 1;
    return table_of(bank_[shadow_bank], table)[entry];
  }
  if (addr >= reg::kHistBase && addr < reg::kHistBase + 4 * kHistBins) {
    return result_stats_.hist[(addr - reg::kHistBase) / 4];
  }
  if (addr >= reg::kZonesBase && addr < reg::kZonesBase + 4 * kZones * kZoneWords) {
    return result_stats_.zones[(addr - reg::kZonesBase) / 4];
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
  no_history_next_ = true;
  ltm_built_ = false;
}

// FRAME SEQUENCE
bool Model::frame_start(Stamp* stamp) {
  if (aborting_) {
    if (!ctrl_enable_bit_) return false;
    count(kCntFrameStart);
    Flight flight;
    flight.dropped = true;
    dropped_.push_back(flight);
    return false;
  }
  if (!enable_) return false;
  count(kCntFrameStart);

  int previous = context_index_;
  context_index_ ^= 1;
  Flight flight;
  bool history_lost = false;
  if (commit_pending_) {
    context_[context_index_] = shadow_;
    for (int word : kHistoryWords) {
      history_lost |= shadow_.word[word] != context_[previous].word[word];
    }
    history_lost |= (shadow_.word[kCwTnrCtrl] ^ context_[previous].word[kCwTnrCtrl]) & 1;
    for (int t = 0; t < kTables; ++t) {
      if (table_written_[t]) active_bank_[t] ^= 1;
      table_written_[t] = false;
    }
    commit_pending_ = false;
    flight.took_commit = true;
  } else {
    context_[context_index_] = context_[previous];
  }

  flight.stamp.tag = frames_accepted_ & 15;
  flight.stamp.ctx = context_index_;
  for (int t = 0; t < kTables; ++t) flight.stamp.bank[t] = active_bank_[t];
  flight.stamp.no_history = no_history_next_ || history_lost;
  no_history_next_ = false;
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
  results_valid_ = true;
  results_known_ = flight.processed;
  result_frame_ = flight.number;
  if (flight.processed) {
    result_crc_y_ = flight.crc_y;
    result_crc_uv_ = flight.crc_uv;
    result_stats_ = flight.stats;
  }
  in_flight_.pop_front();
  count(kCntFrameDone);
}

bool Model::uses_reference(const Stamp& stamp) const {
  const ReferenceFrame& previous = reference_[stamp.ctx ^ 1];
  return (context_[stamp.ctx].word[kCwTnrCtrl] & 1) && !stamp.no_history && previous.written &&
         !previous.write_error;
}

FrameResult Model::process(const Stamp& stamp, const RawFrame& frame,
                           const Injection& injection) {
  const ReferenceFrame* read = uses_reference(stamp) ? &reference_[stamp.ctx ^ 1] : nullptr;

  // Local tone mapping takes the previous frame's gains only where that frame
  // built them under the same frame size and grid
  const Config& config = context_[stamp.ctx];
  bool ltm_active = (config.word[kCwToneCtrl] & 2) && ltm_built_ &&
                    config.word[kCwFrameSize] == ltm_frame_size_ &&
                    config.word[kCwToneGrid] == ltm_tone_grid_;
  FrameResult result = compute(config, tables_for(stamp), stamp, frame, injection, read,
                               ltm_active ? &ltm_next_ : nullptr, rules_);
  Cfg cfg = decode_config(config);
  for (int zy = 0; zy < cfg.zones_y; ++zy) {
    for (int zx = 0; zx < cfg.zones_x; ++zx) ltm_next_[16 * zy + zx] = result.zone_gain[16 * zy + zx];
  }
  ltm_built_ = true;
  ltm_frame_size_ = config.word[kCwFrameSize];
  ltm_tone_grid_ = config.word[kCwToneGrid];

  for (Flight& flight : in_flight_) {
    if (flight.processed || flight.stamp.tag != stamp.tag || flight.stamp.ctx != stamp.ctx) continue;
    flight.processed = true;
    flight.stats = result.stats;
    flight.crc_y = result.crc_y;
    flight.crc_uv = result.crc_uv;
    break;
  }

  if (result.writes_reference) {
    ReferenceFrame& written = reference_[stamp.ctx];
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
  reference_[stamp.ctx].write_error = true;
  count(kCntRefWriteError, bursts);
  err_status_ |= 1u << kCauseRefWrite;
}

FrameResult Model::run_frame(const RawFrame& frame, const Injection& injection) {
  Stamp stamp;
  if (!frame_start(&stamp)) return FrameResult{};
  FrameResult result = process(stamp, frame, injection);
  frame_passed_last_unit();
  frame_done();
  return result;
}

Tables Model::tables_for(const Stamp& stamp) const {
  Tables tables;
  tables.lsc = bank_[stamp.bank[kTableLsc]].lsc;
  tables.ghost = bank_[stamp.bank[kTableGhost]].ghost;
  tables.sdn = bank_[stamp.bank[kTableSdn]].sdn;
  tables.tone = bank_[stamp.bank[kTableTone]].tone;
  tables.noise = bank_[stamp.bank[kTableNoise]].noise;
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
  const ReferenceFrame* read = fixed.uses_reference ? &reference_[stamp.ctx ^ 1] : nullptr;
  DoubleResult result = compute_double(context_[stamp.ctx], tables_for(stamp), frame, &fixed, read,
                                       fixed.ltm_active ? &ltm_next_double_ : nullptr);
  if (fixed.writes_reference) reference_[stamp.ctx].value = result.tnr;
  Cfg cfg = decode_config(context_[stamp.ctx]);
  for (int zy = 0; zy < cfg.zones_y; ++zy) {
    for (int zx = 0; zx < cfg.zones_x; ++zx) {
      ltm_next_double_[16 * zy + zx] = result.zone_gain[16 * zy + zx];
    }
  }
  return result;
}

// FAULTS AND ABORT
void Model::count(Counter index, uint32_t amount) { counter_[index] += amount; }

void Model::log_fault(Cause cause, int exposure, int line) {
  err_status_ |= 1u << cause;
  if (!((kFatalMask >> cause) & 1)) return;
  if (err_cause_ >> 31) return;
  err_cause_ = (1u << 31) | (uint32_t(exposure & 3) << 8) | (cause & 15);
  err_frame_ = frames_accepted_;
  err_line_ = line & 0xFFF;
}

void Model::fault(Cause cause, int exposure, int line) {
  log_fault(cause, exposure, line);
  if (((kFatalMask >> cause) & 1) && !aborting_) start_abort();
}

void Model::frame_start_fault(Cause cause, int exposure, int line) {
  if (aborting_ ? !ctrl_enable_bit_ : !enable_) return;
  count(kCntFrameStart);
  Flight flight;
  flight.dropped = true;
  dropped_.push_back(flight);
  fault(cause, exposure, line);
}

void Model::start_abort() { aborting_ = true; }

void Model::abort_complete() {
  if (!aborting_) return;
  count(kCntFrameAbort, in_flight_.size() + dropped_.size());
  in_flight_.clear();
  dropped_.clear();
  aborting_ = false;
  no_history_next_ = true;
  ltm_built_ = false;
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
  return config;
}

}  // namespace da
