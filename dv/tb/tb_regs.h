#pragma once

#include <cstdint>

#include "da_isp_regs.h"

namespace tb::reg {

constexpr uint32_t kId = DA_ISP_ID;
constexpr uint32_t kIdValue = DA_ISP_ID_VALUE;
constexpr uint32_t kCtrl = DA_ISP_CTRL;
constexpr uint32_t kStatus = DA_ISP_STATUS;
constexpr uint32_t kIrqEnable = DA_ISP_IRQ_ENABLE;
constexpr uint32_t kErrStatus = DA_ISP_ERR_STATUS;
constexpr uint32_t kErrCause = DA_ISP_ERR_CAUSE;
constexpr uint32_t kErrFrame = DA_ISP_ERR_FRAME;
constexpr uint32_t kErrLine = DA_ISP_ERR_LINE;
constexpr uint32_t kResultFrame = DA_ISP_RESULT_FRAME;
constexpr uint32_t kCrcY = DA_ISP_CRC_Y;
constexpr uint32_t kCrcUv = DA_ISP_CRC_UV;
constexpr uint32_t kCrcIr = DA_ISP_CRC_IR;
constexpr uint32_t kWatchdog = DA_ISP_WATCHDOG;
constexpr uint32_t kAbortLimit = DA_ISP_ABORT_LIMIT;
constexpr uint32_t kBusTimeout = DA_ISP_BUS_TIMEOUT;
constexpr uint32_t kBusTimeoutReset = DA_ISP_BUS_TIMEOUT_RESET;
constexpr uint32_t kBusTimeoutMask = DA_ISP_BUS_TIMEOUT_MASK;
constexpr uint32_t kHistBase = DA_ISP_HIST_BASE;
constexpr uint32_t kZonesBase = DA_ISP_ZONES_BASE;

constexpr uint32_t kCtrlEnable = DA_ISP_CTRL_ENABLE_MASK;
constexpr uint32_t kCtrlCommit = DA_ISP_CTRL_COMMIT_MASK;
constexpr uint32_t kStatusIdle = DA_ISP_STATUS_IDLE_MASK;
constexpr uint32_t kStatusBusy = DA_ISP_STATUS_BUSY_MASK;
constexpr uint32_t kStatusInitDone = DA_ISP_STATUS_INIT_DONE_MASK;
constexpr uint32_t kStatusAborting = DA_ISP_STATUS_ABORTING_MASK;
constexpr uint32_t kStatusInFlightMask = DA_ISP_STATUS_IN_FLIGHT_MASK;
constexpr uint32_t kStatusInFlightShift = DA_ISP_STATUS_IN_FLIGHT_SHIFT;
constexpr uint32_t kStatusResultsValid = DA_ISP_STATUS_RESULTS_VALID_MASK;
constexpr uint32_t kStatusScrubbing = DA_ISP_STATUS_SCRUBBING_MASK;
constexpr uint32_t kErrCauseValid = DA_ISP_ERR_CAUSE_VALID_MASK;

constexpr int kCounters = DA_ISP_CNT_COUNT;
constexpr int kCounterFrameStart = (DA_ISP_CNT_FRAME_START - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterFrameDone = (DA_ISP_CNT_FRAME_DONE - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterFrameAbort = (DA_ISP_CNT_FRAME_ABORT - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterAlignCorrected = (DA_ISP_CNT_ALIGN_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterAlignUncorrectable = (DA_ISP_CNT_ALIGN_UNCORRECTABLE - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterFeCorrected = (DA_ISP_CNT_FE_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterFeUncorrectable = (DA_ISP_CNT_FE_UNCORRECTABLE - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterDpcReplaced = (DA_ISP_CNT_DPC_REPLACED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterGhost = (DA_ISP_CNT_GHOST - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterChromaCorrected = (DA_ISP_CNT_CHROMA_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterChromaUncorrectable = (DA_ISP_CNT_CHROMA_UNCORRECTABLE - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterBufferCorrected = (DA_ISP_CNT_BUFFER_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterTnrCorrected = (DA_ISP_CNT_TNR_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterTnrConcealed = (DA_ISP_CNT_TNR_CONCEALED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterTnrInvalid = (DA_ISP_CNT_TNR_INVALID - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterRefCorrected = (DA_ISP_CNT_REF_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterRefFlagged = (DA_ISP_CNT_REF_FLAGGED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterRefFallback = (DA_ISP_CNT_REF_FALLBACK - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterRefReadError = (DA_ISP_CNT_REF_READ_ERROR - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterRefWriteError = (DA_ISP_CNT_REF_WRITE_ERROR - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterTableCorrected = (DA_ISP_CNT_TABLE_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterSdnCorrected = (DA_ISP_CNT_SDN_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterSdnConcealed = (DA_ISP_CNT_SDN_CONCEALED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterSdnInvalid = (DA_ISP_CNT_SDN_INVALID - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterDmsCorrected = (DA_ISP_CNT_DMS_CORRECTED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterDmsConcealed = (DA_ISP_CNT_DMS_CONCEALED - DA_ISP_CNT_BASE) / 4;
constexpr int kCounterDmsInvalid = (DA_ISP_CNT_DMS_INVALID - DA_ISP_CNT_BASE) / 4;

inline uint32_t counter(int index) { return DA_ISP_CNT_BASE + 4u * static_cast<uint32_t>(index); }

inline const char* counter_name(int index) {
  static const char* const names[] = {
      "CNT_FRAME_START",      "CNT_FRAME_DONE",        "CNT_FRAME_ABORT",
      "CNT_ALIGN_CORRECTED",  "CNT_ALIGN_UNCORRECTABLE", "CNT_FE_CORRECTED",
      "CNT_FE_UNCORRECTABLE", "CNT_DPC_REPLACED",      "CNT_TABLE_CORRECTED",
      "CNT_GHOST",            "CNT_SDN_CORRECTED",     "CNT_SDN_CONCEALED",
      "CNT_SDN_INVALID",      "CNT_DMS_CORRECTED",     "CNT_DMS_CONCEALED",
      "CNT_DMS_INVALID",      "CNT_CHROMA_CORRECTED",  "CNT_CHROMA_UNCORRECTABLE",
      "CNT_BUFFER_CORRECTED", "CNT_TNR_CORRECTED",     "CNT_TNR_CONCEALED",
      "CNT_TNR_INVALID",      "CNT_REF_CORRECTED",     "CNT_REF_FLAGGED",
      "CNT_REF_FALLBACK",     "CNT_REF_READ_ERROR",    "CNT_REF_WRITE_ERROR"};
  return index >= 0 && index < kCounters ? names[index] : "counter";
}

inline uint32_t shadow(int word) { return DA_ISP_CFG_ADDR(static_cast<uint32_t>(word)); }

constexpr uint32_t kTableBase[6] = {DA_ISP_TBL_LSC_BASE,  DA_ISP_TBL_GHOST_BASE, DA_ISP_TBL_SDN_BASE,
                                    DA_ISP_TBL_TONE_BASE, DA_ISP_TBL_NOISE_BASE, DA_ISP_TBL_IR_BASE};
constexpr uint32_t kTableEntries[6] = {DA_ISP_TBL_LSC_ENTRIES,  DA_ISP_TBL_GHOST_ENTRIES,
                                       DA_ISP_TBL_SDN_ENTRIES,  DA_ISP_TBL_TONE_ENTRIES,
                                       DA_ISP_TBL_NOISE_ENTRIES, DA_ISP_TBL_IR_ENTRIES};

inline uint32_t table(int table_index, int entry) {
  return DA_ISP_TBL_ADDR(kTableBase[table_index], static_cast<uint32_t>(entry));
}

inline uint32_t cause_bit(int cause) { return 1u << cause; }

constexpr int kCauseCameraIndex = DA_ISP_CAUSE_CAMERA_INDEX;
constexpr int kCauseRefRead = DA_ISP_CAUSE_REF_READ;
constexpr int kCauseRefWrite = DA_ISP_CAUSE_REF_WRITE;
constexpr uint32_t kCauseFatalMask = DA_ISP_CAUSE_FATAL_MASK;
constexpr uint32_t kCauseAllMask = DA_ISP_CAUSE_ALL_MASK;
constexpr uint32_t kErrCauseCamera = DA_ISP_ERR_CAUSE_CAMERA_MASK;

// CAMERA WINDOWS
// Camera c's copy of a per-camera register, shadow word, table entry or
// statistics word sits at camera(c, address of camera 0). Global registers
// exist in camera 0's window only.
constexpr int kCameras = DA_ISP_CAMERAS;
constexpr uint32_t kCameraWindow = DA_ISP_CAMERA_WINDOW;
constexpr uint32_t kWindowMask = kCameraWindow * kCameras - 1;

inline uint32_t camera(int index, uint32_t address) {
  return DA_ISP_CAMERA(static_cast<uint32_t>(index)) + address;
}

// Shadow words of the temporal path
constexpr int kTnrCtrl = (DA_ISP_TNR_CTRL - DA_ISP_CFG_BASE) / 4;
constexpr int kTnrRamp = (DA_ISP_TNR_RAMP - DA_ISP_CFG_BASE) / 4;
constexpr int kRefBase0Lo = (DA_ISP_REF_BASE_0_LO - DA_ISP_CFG_BASE) / 4;
constexpr int kRefBase0Hi = (DA_ISP_REF_BASE_0_HI - DA_ISP_CFG_BASE) / 4;
constexpr int kRefBase1Lo = (DA_ISP_REF_BASE_1_LO - DA_ISP_CFG_BASE) / 4;
constexpr int kRefBase1Hi = (DA_ISP_REF_BASE_1_HI - DA_ISP_CFG_BASE) / 4;
constexpr int kRefStride = (DA_ISP_REF_STRIDE - DA_ISP_CFG_BASE) / 4;

// Shadow words of tone mapping and statistics
constexpr int kToneCtrl = (DA_ISP_TONE_CTRL - DA_ISP_CFG_BASE) / 4;
constexpr int kToneGrid = (DA_ISP_TONE_GRID - DA_ISP_CFG_BASE) / 4;
constexpr int kLtmTarget = (DA_ISP_LTM_TARGET - DA_ISP_CFG_BASE) / 4;
constexpr int kLtmLimit = (DA_ISP_LTM_LIMIT - DA_ISP_CFG_BASE) / 4;
constexpr int kStatsAwb = (DA_ISP_STATS_AWB - DA_ISP_CFG_BASE) / 4;

// Shadow words of four-exposure frames
constexpr int kExposures = (DA_ISP_EXPOSURES - DA_ISP_CFG_BASE) / 4;
constexpr int kMergeRatio3 = (DA_ISP_MERGE_RATIO3 - DA_ISP_CFG_BASE) / 4;
constexpr int kBlack3Low = (DA_ISP_BLACK_3_01 - DA_ISP_CFG_BASE) / 4;
constexpr int kBlack3High = (DA_ISP_BLACK_3_23 - DA_ISP_CFG_BASE) / 4;
constexpr int kWhite3 = (DA_ISP_WHITE_3 - DA_ISP_CFG_BASE) / 4;
constexpr int kMergeKnee2 = (DA_ISP_MERGE_KNEE2 - DA_ISP_CFG_BASE) / 4;
constexpr uint32_t kStaggerD3Shift = DA_ISP_STAGGER_D3_SHIFT;
constexpr uint32_t kStaggerD3Mask = DA_ISP_STAGGER_D3_MASK;
constexpr int kCfgWords = DA_ISP_CFG_WORDS;

// Shadow words of RGB-IR frames
constexpr int kPattern = (DA_ISP_PATTERN - DA_ISP_CFG_BASE) / 4;
constexpr int kCcmIr0 = (DA_ISP_CCM_IR_0 - DA_ISP_CFG_BASE) / 4;
constexpr int kCcmIr1 = (DA_ISP_CCM_IR_1 - DA_ISP_CFG_BASE) / 4;
constexpr int kIrBaseLo = (DA_ISP_IR_BASE_LO - DA_ISP_CFG_BASE) / 4;
constexpr int kIrBaseHi = (DA_ISP_IR_BASE_HI - DA_ISP_CFG_BASE) / 4;
constexpr int kIrPlane = (DA_ISP_IR_PLANE - DA_ISP_CFG_BASE) / 4;
constexpr uint32_t kIrPlaneEnable = DA_ISP_IR_PLANE_ENABLE_MASK;

}  // namespace tb::reg
