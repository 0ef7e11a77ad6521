#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <utility>
#include <vector>

namespace da {

// GEOMETRY AND FORMATS
constexpr int kExposures = 4;  // exposure lanes; a three-exposure frame leaves exposure 3 empty
constexpr int kTables = 6;
constexpr int kCfgWords = 61;
constexpr int kRawMax = 4095;
constexpr uint32_t kLinMax = 4095u << 14;             // largest sample, u20.6
constexpr uint64_t kWideMax = uint64_t(4095) << 22;  // largest sample, u20.14

enum Table {
  kTableLsc = 0,
  kTableGhost = 1,
  kTableSdn = 2,
  kTableTone = 3,
  kTableNoise = 4,
  kTableIr = 5
};

// COLOUR FILTER PATTERNS
// PATTERN[1:0]; code 3 runs as Bayer
enum Pattern : uint8_t {
  kPatternBayer = 0,
  kPatternRgbIr2 = 1,
  kPatternRgbIr4 = 2,
  kPatternReserved = 3
};

// Channel of a site, also the black-level slot and LSC grid of a 4x4 site
enum Channel : uint8_t { kChannelR = 0, kChannelG = 1, kChannelIr = 2, kChannelB = 3 };

// Channel of pixel (x, y) for PATTERN[1:0], PATTERN[11:8] and STAGGER.cfa,
// as da_pkg::site_channel gives it
int site_channel(int pattern, int phase, int cfa, int x, int y);

enum SampleClass : uint8_t {
  kClassValid = 0,
  kClassSaturated = 1,
  kClassConcealed = 2,
  kClassInvalid = 3
};

enum Cause : uint8_t {
  kCauseLineLength = 0,
  kCauseLineOrder = 1,
  kCauseExposureIndex = 2,
  kCauseCameraIndex = 3,
  kCauseFrameStart = 4,
  kCauseBeatGap = 5,
  kCausePoolOverflow = 6,
  kCauseOutWrite = 7,
  kCauseTableFatal = 8,
  kCauseOutBuffer = 9,
  kCauseWatchdog = 10,
  kCauseBusTimeout = 11,
  kCauseBusHang = 12,
  kCausePixelCorrected = 13,
  kCausePixelLost = 14,
  kCauseTableCorrected = 15,
  kCauseTableUnusedBank = 16,
  kCauseRefRead = 17,
  kCauseRefWrite = 18,
  kCauseScrubRead = 19,
  kCauseScrubWrite = 20
};

constexpr int kCameras = 2;
constexpr uint32_t kFatalCauses = 0x1FFF;

// Register addresses
namespace reg {
constexpr uint32_t kId = 0x0000;
constexpr uint32_t kCtrl = 0x0004;
constexpr uint32_t kStatus = 0x0008;
constexpr uint32_t kIrqEnable = 0x000C;
constexpr uint32_t kErrStatus = 0x0010;
constexpr uint32_t kErrCause = 0x0014;
constexpr uint32_t kErrFrame = 0x0018;
constexpr uint32_t kErrLine = 0x001C;
constexpr uint32_t kWatchdog = 0x0020;
constexpr uint32_t kAbortLimit = 0x0024;
constexpr uint32_t kBusTimeout = 0x0028;
constexpr uint32_t kResultFrame = 0x002C;
constexpr uint32_t kCrcY = 0x0030;
constexpr uint32_t kCrcUv = 0x0034;
constexpr uint32_t kCrcIr = 0x0038;
constexpr uint32_t kCounterBase = 0x0040;
constexpr int kCounters = 27;
constexpr uint32_t kShadowBase = 0x0100;
constexpr uint32_t kTableLscBase = 0x8000;
constexpr uint32_t kTableGhostBase = 0xA000;
constexpr uint32_t kTableSdnBase = 0xA100;
constexpr uint32_t kTableToneBase = 0xA200;
constexpr uint32_t kTableNoiseBase = 0xA400;
constexpr uint32_t kTableIrBase = 0xA600;
constexpr uint32_t kHistBase = 0xB000;
constexpr uint32_t kZonesBase = 0xC000;
constexpr uint32_t kStatusResultsValid = 0x80;
constexpr uint32_t kStatusScrubbing = 0x100;
constexpr uint32_t kScrubBase = 0x00B0;  // per camera, in every window
constexpr int kScrubCounters = 4;
constexpr uint32_t kCameraWindow = 0x10000;
constexpr uint32_t kAddressMask = 0x1FFFC;  // 17-bit byte address, bits [1:0] ignored
}  // namespace reg

// Counter index, address kCounterBase + 4 * index
enum Counter {
  kCntFrameStart = 0,
  kCntFrameDone,
  kCntFrameAbort,
  kCntAlignCorrected,
  kCntAlignUncorrectable,
  kCntFeCorrected,
  kCntFeUncorrectable,
  kCntDpcReplaced,
  kCntTableCorrected,
  kCntGhost,
  kCntSdnCorrected,
  kCntSdnConcealed,
  kCntSdnInvalid,
  kCntDmsCorrected,
  kCntDmsConcealed,
  kCntDmsInvalid,
  kCntChromaCorrected,
  kCntChromaUncorrectable,
  kCntBufferCorrected,
  kCntTnrCorrected,
  kCntTnrConcealed,
  kCntTnrInvalid,
  kCntRefCorrected,
  kCntRefFlagged,
  kCntRefFallback,
  kCntRefReadError,
  kCntRefWriteError
};

// HDR SAMPLE
constexpr int kSegments = 80;
constexpr int kSegmentCodes = 24;
constexpr int kLinearCodes = 128;

struct Sample {
  uint8_t cls = kClassValid;
  uint8_t exponent = 0;
  uint16_t mantissa = 0;

  uint64_t wide() const;  // exact value W, u20.14
  uint32_t lin() const;   // L = (W + 128) >> 8, u20.6
  double value() const;   // W / 2^14
  uint32_t bits() const;  // hdr_t packing {cls, exponent, mantissa}
  static Sample from_bits(uint32_t bits);
  bool operator==(const Sample& other) const {
    return cls == other.cls && exponent == other.exponent && mantissa == other.mantissa;
  }
  bool operator!=(const Sample& other) const { return !(*this == other); }
};

// Exponent-0 segment starts B[0..80] and steps S[0..79], u20.14
uint32_t segment_base(int segment);
uint32_t segment_step(int segment);

// Nearest sample to a u20.14 value, the larger of two equally near, clamped
Sample round_wide(uint64_t wide, uint8_t cls);

// CODES
struct SecdedDecode {
  uint32_t data = 0;
  bool corrected = false;
  bool uncorrectable = false;
};

constexpr int kSecdedMaxData = 32;

uint32_t secded_checks(int data_bits);
uint32_t secded_encode(uint32_t data, int data_bits);
SecdedDecode secded_decode(uint32_t codeword, int data_bits);
uint64_t secded_encode_wide(uint64_t data, int data_bits);  // up to kSecdedMaxData
SecdedDecode secded_decode_wide(uint64_t codeword, int data_bits);

// Tile-cache word: the 32-bit reference word under a (39,32) code
constexpr int kCacheWordBits = 39;
constexpr uint32_t kCacheFlaggedWord = 0x00C00000;  // clean head, both mantissa parity rows failing
constexpr int kHistoryMax = 7;

// 36-bit pool, window and table RAM word: two (18,12) codewords interleaved
uint64_t pair_encode(uint16_t data0, uint16_t data1);
std::array<SecdedDecode, 2> pair_decode(uint64_t word);

struct ProtDecode {
  Sample sample;  // head as corrected, mantissa as read
  bool corrected = false;
  bool head_fail = false;
  bool mantissa_fail = false;
};

uint32_t prot_encode(const Sample& sample);
ProtDecode prot_decode(uint32_t word);

// Reference word: the protected word, history h in [26:24] and the five
// check bits of the mantissa-and-history code in [31:27]. prot holds the
// head as the protected word decodes it and the mantissa after the code.
struct RefDecode {
  ProtDecode prot;
  uint8_t history = 0;     // after the code, passed on as read when flagged
  bool corrected = false;  // head, mantissa or history corrected
  bool broken = false;     // head uncorrectable
  bool flagged = false;    // mantissa-and-history code uncorrectable
};

uint32_t ref_encode(const Sample& sample, uint8_t history);
RefDecode ref_decode(uint32_t word);

// Reference word of release 1.0, for comparisons only
uint32_t ref_encode_release_1_0(const Sample& sample, uint8_t history);
RefDecode ref_decode_release_1_0(uint32_t word);

// RULES UNDER FAULTS
// The defaults are the specification. The other settings exist for
// experiments that compare fault responses and are never used by a check
// of the design.
struct Rules {
  // Reference word with the (8,4) history code and mantissa parity only,
  // history reset to 0, cache failures kept usable as flagged words, and
  // stored invalid pixels serving as neighbours in the line stores
  bool release_1_0 = false;
  // A broken reference word makes its tile fall back
  bool broken_word_fallback = true;
};

// INPUT FRAME
// The exposures as the sensor saw them, 12-bit codes in raster order. raw[3]
// stays empty in a three-exposure frame.
struct RawFrame {
  int width = 0;
  int height = 0;
  int exposures = 3;
  std::vector<uint16_t> raw[kExposures];
};

// FAULT INJECTION
// Flips applied to a stored word for as long as the pixel is held. Rows and
// columns are frame coordinates of the pixel (or of the beat's left pixel).
// In the line stores a flip is seen by reading rows from from_row on, the
// rows generated after the frame being rows H and up. A line-store flip may
// instead be placed by the RAM reads of its word that come before it
// (reads >= 0), as the RAM models place it, and from_row then follows from
// the read order of the store.
struct WordFlip {
  int exposure = 0;  // pool and fe window only
  int row = 0;
  int col = 0;
  uint64_t mask = 0;  // XOR on the stored word
  int from_row = 0;   // line stores only
  int reads = -1;     // line stores only, RAM reads of the word before the flip lands
};

// LINE STORE READ ORDER
// Word p of a stored row holds columns 4p to 4p + 3 and is read from its RAM
// once by each row below it. Word 0 is read from the RAM only from the
// second row below on, because the row directly below takes it from a copy
// in flops. A flip after n RAM reads is therefore seen from this row on.
int store_seen_from(int row, int col, int reads);

// A reference tile is the read burst of 16 words that holds pixels 16 * tile
// to 16 * tile + 15 of a reference row.
struct TileError {
  int row = 0;
  int tile = 0;
  uint8_t resp = 2;  // SLVERR or DECERR on at least one beat
};

struct Injection {
  std::vector<WordFlip> pool;       // 36-bit beat word, col even
  std::vector<WordFlip> fe_window;  // 36-bit beat word, col even
  std::vector<WordFlip> tnr_store;  // 24-bit protected word
  std::vector<WordFlip> sdn_store;  // 24-bit protected word
  std::vector<WordFlip> dms_store;  // 24-bit protected word
  std::vector<WordFlip> chroma;     // 32-bit beat word, row = UV row, col = beat
  std::vector<WordFlip> ref_dram;   // 32-bit reference word in DRAM, before the read
  std::vector<WordFlip> ref_cache;  // 39-bit cache codeword of a reference word, seen from
                                    // output row from_row on
  std::vector<TileError> ref_read;  // read bursts answered with an error
  bool empty() const {
    return pool.empty() && fe_window.empty() && tnr_store.empty() && sdn_store.empty() &&
           dms_store.empty() && chroma.empty() && ref_dram.empty() && ref_cache.empty() &&
           ref_read.empty();
  }
};

// STATISTICS
constexpr int kHistBins = 256;
constexpr int kZones = 256;        // 16 x 16
constexpr int kZoneWords = 8;      // RSUM, GSUM, BSUM, AWB_COUNT, YSUM, PIXELS, GAIN, zero
constexpr uint16_t kUnityGain = 256;

enum ZoneWord {
  kZoneRsum = 0,
  kZoneGsum,
  kZoneBsum,
  kZoneAwbCount,
  kZoneYsum,
  kZonePixels,
  kZoneGain
};

// One frame's statistics as the windows read them
struct FrameStats {
  std::vector<uint32_t> hist = std::vector<uint32_t>(kHistBins, 0);
  std::vector<uint32_t> zones = std::vector<uint32_t>(kZones * kZoneWords, 0);
  uint32_t zone(int z, int word) const { return zones[size_t(z) * kZoneWords + word]; }
};

int histogram_bin(uint32_t luminance);
uint32_t zone_rcp(int fraction);  // RCP[f], f = 0 .. 127
uint16_t zone_gain(uint32_t ysum, uint32_t pixels, uint32_t target, uint32_t gain_min,
                   uint32_t gain_max);

// CRC-32 of IEEE 802.3, continued from crc (0 to start)
uint32_t crc32_ieee(const uint8_t* data, size_t size, uint32_t crc = 0);

// FRAME RESULT
struct Rgb {
  uint32_t r = 0, g = 0, b = 0;
};

struct Stamp {
  uint8_t camera = 0;
  uint8_t tag = 0;
  uint8_t ctx = 0;
  uint8_t bank[kTables] = {0, 0, 0, 0, 0, 0};  // the camera's active bank per table
  uint8_t ref_read = 1;                        // reference buffers of the camera
  uint8_t ref_write = 0;
  bool no_history = false;
  bool ir_plane = false;  // IR_PLANE.enable and an RGB-IR pattern in the filled context
};

// REFERENCE FRAME
// One buffer as the previous frame left it in DRAM, and the double-precision
// values that the same frame produced.
struct ReferenceFrame {
  int width = 0;
  int height = 0;
  std::vector<uint32_t> words;  // raster order
  std::vector<double> value;    // linear, integer RAW scale
  bool written = false;
  bool write_error = false;
};

// REST SCRUB
// Per-camera counters at kScrubBase + 4 * index, in the swept camera's window
enum ScrubCounter {
  kScrubCorrected = 0,
  kScrubSweeps,
  kScrubReadError,
  kScrubWriteError
};

// A scrub burst: up to 64 words of one row from word first, never across a
// 256-byte boundary. A written burst has the same address and length as its
// read; strobes holds one bit per word, set on the corrected words.
struct ScrubBurst {
  int row = 0;
  int first = 0;
  int words = 0;
  uint64_t address = 0;
  bool read_error = false;
  bool written = false;
  uint64_t strobes = 0;
  std::vector<uint32_t> data;  // words as written, corrected where the strobe is set
};

// One sweep of a resting buffer, in issue order
struct Sweep {
  int camera = 0;  // the swept camera r
  int buffer = 0;
  int width = 0;
  int height = 0;
  uint64_t base = 0;
  uint32_t stride = 0;
  std::vector<ScrubBurst> bursts;
  uint32_t corrected = 0;     // words written back
  uint32_t read_errors = 0;   // bursts with an error beat
  uint32_t write_bursts = 0;  // bursts written back
};

struct Events {
  uint32_t count[reg::kCounters] = {};  // indexed by Counter, pixel events only
};

struct ByteRow {
  uint64_t addr = 0;
  std::vector<uint8_t> bytes;
};

struct FrameResult {
  int width = 0;
  int height = 0;
  int exposures = 3;  // of the frame's context
  Stamp stamp;

  // Planes in raster order, width * height unless noted
  std::vector<uint16_t> align[kExposures];       // RAW as the aligner hands it on
  std::vector<uint8_t> align_flag[kExposures];   // passed on flagged
  std::vector<uint32_t> fe_level[kExposures];    // after black level, before the gain
  std::vector<uint32_t> fe_value[kExposures];    // level * gain, u14.16
  std::vector<uint8_t> fe_saturated[kExposures];
  std::vector<uint32_t> lsc_gain;                // u2.16 per pixel
  std::vector<Sample> merged;
  std::vector<Sample> tnr;
  std::vector<uint16_t> tnr_weight;             // w, u0.8
  std::vector<uint8_t> tnr_history;             // h_new
  std::vector<uint8_t> ref_unusable;            // centre word unusable, flagged, broken or invalid
  std::vector<Sample> sdn;
  std::vector<Rgb> demosaic;
  std::vector<uint32_t> demosaic_ir;            // IR estimate, u20.6, 0 in Bayer frames
  std::vector<uint8_t> demosaic_ir_saturated;   // the IR estimate took a saturated tap
  std::vector<Rgb> ccm;
  std::vector<Rgb> ltm;                          // after the local gain
  std::vector<Rgb> display;                      // 12-bit codes
  std::vector<uint16_t> y;                       // 10-bit
  std::vector<uint16_t> u_full;                  // 10-bit, before 4:2:0
  std::vector<uint16_t> v_full;
  std::vector<uint16_t> u;                       // (width / 2) * (height / 2)
  std::vector<uint16_t> v;

  // IR plane of an RGB-IR frame, (width / 2) * (height / 2) in plane order,
  // empty in Bayer frames. Sample x' of IR row r is the IR site of input rows
  // 2r and 2r + 1 and columns 2x' and 2x' + 1, and is also the IR sample of
  // beat x' of its row. The plane is computed whatever the stamp says, and
  // written (ir_rows, crc_ir) only where stamp.ir_plane is set.
  int pattern = kPatternBayer;  // of the frame's context, 3 read as Bayer
  int phase = 0;                // PATTERN[11:8], bit 3 cleared in 2x2 frames
  std::vector<uint32_t> ir_sample;               // lin value of the IR site, u20.6
  std::vector<uint16_t> ir_display;              // IR curve, 12-bit
  std::vector<uint16_t> ir;                      // 10-bit IR output

  Events events;

  // Statistics and local tone mapping. zone_gain holds the gains that the
  // frame builds (zones outside the grid 256), ltm_grid the grid it used.
  FrameStats stats;
  std::vector<uint16_t> zone_gain;
  std::vector<uint16_t> ltm_grid;
  bool ltm_active = false;

  // Plane signatures
  uint32_t crc_y = 0;
  uint32_t crc_uv = 0;
  uint32_t crc_ir = 0;  // 0, the CRC of no bytes, where the frame writes no IR plane

  // Reference frame read and written
  bool uses_reference = false;
  bool writes_reference = false;
  std::vector<uint8_t> tile_fallback;  // height * (width / 16)
  std::vector<uint32_t> reference;     // new reference words, raster order

  // Output layout taken from the frame's context
  uint64_t y_base = 0;
  uint64_t uv_base = 0;
  uint32_t y_stride = 0;
  uint32_t uv_stride = 0;
  uint64_t ir_base = 0;
  uint32_t ir_stride = 0;
  uint64_t ref_read_base = 0;
  uint64_t ref_write_base = 0;
  uint32_t ref_stride = 0;

  // Rows exactly as written to memory: sample << 6, little endian
  std::vector<ByteRow> y_rows() const;
  std::vector<ByteRow> uv_rows() const;
  // IR rows, empty where stamp.ir_plane is clear
  std::vector<ByteRow> ir_rows() const;
  // Reference rows, 4-byte little-endian words, empty when nothing is written
  std::vector<ByteRow> ref_rows() const;
};

// DOUBLE-PRECISION RESULT
struct DoubleResult {
  int width = 0;
  int height = 0;
  std::vector<double> merged;       // linear, integer RAW scale, before rounding
  std::vector<uint8_t> saturated;   // merged sample has class saturated
  std::vector<double> tnr;          // after the temporal blend, same scale
  std::vector<double> zone_gain;    // gains built from this frame, 1.0 is unity
  std::vector<double> y;            // 10-bit scale
  std::vector<double> u;            // (width / 2) * (height / 2)
  std::vector<double> v;
  std::vector<double> ir;           // IR plane, 10-bit scale, empty in Bayer frames
};

// METRICS
// Relative errors in percent over pixels with mask set (all when empty). A
// zero reference counts 0 where the measured value is zero too, else 100 %.
struct RedStats {
  double mred = 0;
  double max_red = 0;
  long count = 0;
  long zero_ref = 0;
};

RedStats red(const std::vector<double>& reference, const std::vector<double>& measured,
             const std::vector<uint8_t>& mask = {});
RedStats merge_accuracy(const DoubleResult& reference, const FrameResult& fixed);
double psnr10(const std::vector<double>& reference, const std::vector<uint16_t>& measured);
double psnr10(const std::vector<uint16_t>& reference, const std::vector<uint16_t>& measured);

// CONFIGURATION SNAPSHOT
struct Tables {
  std::vector<uint16_t> lsc;    // 1156
  std::vector<uint16_t> ghost;  // 32
  std::vector<uint16_t> sdn;    // 16
  std::vector<uint16_t> tone;   // 128
  std::vector<uint16_t> noise;  // 32
  std::vector<uint16_t> ir;     // 128
};

struct Config {
  uint32_t word[kCfgWords] = {};
};

// Shadow words of the RGB-IR settings
namespace cfg {
constexpr int kPattern = 55;
constexpr int kCcmIr0 = 56;
constexpr int kCcmIr1 = 57;
constexpr int kIrBaseLo = 58;
constexpr int kIrBaseHi = 59;
constexpr int kIrPlane = 60;
}  // namespace cfg

// The stamp's IR-plane flag of a frame filled from this context
bool ir_plane_of(const Config& config);

// MODEL
// Each camera has its own shadow set, active set, two banks of every table,
// commit request, buffer select, reference buffers, zone gains and results.
// The two contexts hold the frames in flight of either camera. Every call
// without a camera argument means camera 0, as with one camera.
class Model {
 public:
  Model();

  // Reset, then the init engine. Table windows wait until finish_init().
  void reset();
  void finish_init();

  // APB, 17-bit byte addresses: camera c's window starts at c * 0x10000 and
  // the global registers sit in camera 0's window. apb_write returns false
  // where the block answers pslverr.
  bool apb_write(uint32_t addr, uint32_t data);
  uint32_t apb_read(uint32_t addr) const;
  bool irq() const;

  // Frame sequence as seen at the aligner. A frame start while disabled is
  // ignored, during an abort it is dropped. frame_start() returns false
  // where the start is not accepted; camera is the index of the start beat.
  // process() computes a frame on the context and banks its stamp names,
  // which stay fixed while the frame is in flight. The events of
  // frame_passed_last_unit() and frame_done() apply to the oldest frame.
  bool frame_start(Stamp* stamp = nullptr) { return frame_start(0, stamp); }
  bool frame_start(int camera, Stamp* stamp = nullptr);
  FrameResult process(const Stamp& stamp, const RawFrame& frame,
                      const Injection& injection = {});
  void frame_passed_last_unit();
  void frame_done();

  // Accepted start, every stage, done: the usual case
  FrameResult run_frame(const RawFrame& frame, const Injection& injection = {}) {
    return run_frame(0, frame, injection);
  }
  FrameResult run_frame(int camera, const RawFrame& frame, const Injection& injection = {});

  // Faults and abort. A frame-start beat that raises a fault is counted and
  // not accepted. abort_complete() ends every frame in flight and every
  // dropped start with one frame-abort event, in order. camera is what
  // ERR_CAUSE.camera logs: for a stream fault the camera of the frame being
  // received (of the beat when none is), for a table fault the camera of the
  // bank. -1 takes the rule of every other cause, the camera of the oldest
  // frame in flight or 0 when none is.
  void fault(Cause cause, int exposure = 0, int line = 0, int camera = -1);
  void frame_start_fault(Cause cause, int exposure = 0, int line = 0, int camera = -1);
  void abort_complete();
  void set_enable(bool enable);

  // State for checks
  bool enabled() const { return enable_ && !aborting_; }
  bool aborting() const { return aborting_; }
  bool busy(int camera = 0) const;
  bool commit_pending(int camera = 0) const { return camera_[camera].commit_pending; }
  int frames_in_flight() const { return static_cast<int>(in_flight_.size()); }
  // Camera of the oldest frame in flight, 0 when none is
  int oldest_camera() const;
  const Config& context(int index) const { return context_[index]; }
  const Config& shadow(int camera = 0) const { return camera_[camera].shadow; }
  const Config& active(int camera = 0) const { return camera_[camera].active; }
  const Tables& table_bank(int bank, int camera = 0) const { return camera_[camera].bank[bank]; }
  uint32_t counter(Counter index) const { return counter_[index]; }

  // Reference frames. process() reads the buffer of stamp.ref_read of the
  // frame's camera where the frame uses it, and replaces the buffer of
  // stamp.ref_write. ref_write_error() marks the frame of the stamp as
  // written with an error response, counts it and sets REF_WRITE, so that
  // the next frame of its camera does not use the reference. Call it before
  // process() of that next frame.
  void ref_write_error(const Stamp& stamp, uint32_t bursts = 1);
  bool uses_reference(const Stamp& stamp) const;
  const ReferenceFrame& reference(int buffer) const { return camera_[0].reference[buffer]; }
  const ReferenceFrame& reference(int camera, int buffer) const {
    return camera_[camera].reference[buffer];
  }
  // Buffer that the camera's next accepted frame writes
  int ref_select(int camera = 0) const { return camera_[camera].ref_select; }

  // Rest scrub. frame_start(c) decides whether the frame sweeps the other
  // camera's read buffer and, where it does, sweeps the model's image of
  // that buffer at once. Flips that land in DRAM while a reference rests
  // go in with land_reference_flip() between frames, when no sweep runs,
  // and stay in the image until a sweep or the next write replaces them.
  // Scrub read errors are armed before the sweeping frame's start, by row
  // and burst of the row (burst k holds words 64k to 64k + 63). A sweep's
  // counters and causes count at the sweeping frame's done and are dropped
  // by an abort, which also puts back the image as it was before the sweep,
  // because an aborted sweep leaves a part of its words written that only
  // timing decides. scrub_write_error() marks a scrub write of the camera as
  // answered with an error, which counts, sets SCRUB_WRITE and leaves the
  // camera's next frame without the reference; call it before the next
  // frame start. buffer names the swept buffer where the camera has started
  // a frame since the sweep began, -1 for the camera's read buffer.
  void land_reference_flip(int camera, int buffer, int row, int col, uint32_t mask);
  void arm_scrub_read_error(int camera, int row, int burst);
  void scrub_write_error(int camera, uint32_t bursts = 1, int buffer = -1);
  // Sweep that the newest accepted start began, nullptr where it swept nothing
  const Sweep* newest_sweep() const { return newest_sweep_valid_ ? &newest_sweep_ : nullptr; }
  uint32_t sweeps_started() const { return sweeps_started_; }
  bool scrubbing(int camera) const;
  uint32_t scrub_counter(int camera, ScrubCounter index) const { return camera_[camera].scrub_count[index]; }
  // Buffer that a sweep of the camera would read now
  int rest_buffer(int camera) const { return camera_[camera].ref_select ^ 1; }
  // Called with every sweep that a start begins, and with nullptr where an
  // abort or reset drops the sweeps in flight
  void set_sweep_listener(std::function<void(const Sweep*)> listener) { sweep_listener_ = std::move(listener); }

  // Pipeline alone, on a given configuration. reference is the buffer that
  // the frame reads, nullptr where it uses none.
  // grid is the active grid of 256 zone gains, nullptr for unity.
  static FrameResult compute(const Config& config, const Tables& tables, const Stamp& stamp,
                             const RawFrame& frame, const Injection& injection = {},
                             const ReferenceFrame* reference = nullptr,
                             const std::vector<uint16_t>* grid = nullptr,
                             const Rules& rules = Rules{});
  // The double-precision frame takes the blend weights of fixed, the result
  // of compute() on the same frame, and blends with the reference's values.
  // grid holds the double zone gains of the previous frame, nullptr for unity.
  static DoubleResult compute_double(const Config& config, const Tables& tables,
                                     const RawFrame& frame, const FrameResult* fixed = nullptr,
                                     const ReferenceFrame* reference = nullptr,
                                     const std::vector<double>* grid = nullptr);
  DoubleResult run_double(const RawFrame& frame) const;  // newest context
  DoubleResult run_double(const Stamp& stamp, const RawFrame& frame) const;
  // Double-precision frame of a processed one, whose values then become
  // those of the frame's reference buffer for the next frame's blend
  DoubleResult run_double(const FrameResult& fixed, const RawFrame& frame);
  Tables tables_for(const Stamp& stamp) const;
  const Stamp& newest_stamp() const { return newest_stamp_; }

  // Results of the camera's last completed frame: RESULT_FRAME, CRC_Y,
  // CRC_UV, CRC_IR and the statistics windows. results_known() is false where that
  // frame was never given to process().
  bool results_valid(int camera = 0) const { return camera_[camera].results_valid; }
  bool results_known(int camera = 0) const { return camera_[camera].results_known; }
  uint32_t result_frame(int camera = 0) const { return camera_[camera].result_frame; }
  uint32_t result_crc_y(int camera = 0) const { return camera_[camera].result_crc_y; }
  uint32_t result_crc_uv(int camera = 0) const { return camera_[camera].result_crc_uv; }
  uint32_t result_crc_ir(int camera = 0) const { return camera_[camera].result_crc_ir; }
  const FrameStats& result_stats(int camera = 0) const { return camera_[camera].result_stats; }
  // Whether the camera's next processed frame may use the gains built so far
  bool ltm_built(int camera = 0) const { return camera_[camera].ltm_built; }
  const std::vector<uint16_t>& ltm_next(int camera = 0) const { return camera_[camera].ltm_next; }

  // Experiment settings for process(), the specification by default
  void set_rules(const Rules& rules) { rules_ = rules; }
  const Rules& rules() const { return rules_; }

  static Config reset_config();
  static Tables default_tables();

 private:
  struct Flight {
    Stamp stamp;
    bool took_commit = false;
    bool passed = false;
    bool dropped = false;  // start that was never accepted
    uint32_t number = 0;   // frame starts accepted before it
    bool processed = false;
    FrameStats stats;
    uint32_t crc_y = 0;
    uint32_t crc_uv = 0;
    uint32_t crc_ir = 0;
    bool sweeps = false;  // the frame swept the other camera
    Sweep sweep;
    std::vector<uint32_t> unswept;  // the swept image before the sweep
  };

  struct Camera {
    Config shadow;
    Config active;
    Tables bank[2];  // table t of bank b is bank[b] field t
    uint8_t active_bank[kTables] = {};
    bool table_written[kTables] = {};
    bool commit_pending = false;
    bool no_history_next = true;
    uint8_t ref_select = 0;
    ReferenceFrame reference[2];

    // Zone gains for the camera's next frame and the settings they were
    // built with
    bool ltm_built = false;
    std::vector<uint16_t> ltm_next = std::vector<uint16_t>(kZones, kUnityGain);
    std::vector<double> ltm_next_double = std::vector<double>(kZones, 1.0);
    uint32_t ltm_frame_size = 0;
    uint32_t ltm_tone_grid = 0;

    uint32_t scrub_count[reg::kScrubCounters] = {};
    std::vector<std::pair<int, int>> scrub_read_errors;  // (row, burst) for the next sweep

    bool results_valid = false;
    bool results_known = true;
    uint32_t result_frame = 0;
    uint32_t result_crc_y = 0;
    uint32_t result_crc_uv = 0;
    uint32_t result_crc_ir = 0;
    FrameStats result_stats;
  };

  void count(Counter index, uint32_t amount = 1);
  void log_fault(Cause cause, int exposure, int line, int camera);
  void start_abort();
  void lose_history();
  bool sweep_due(int camera) const;
  Sweep run_sweep(int camera);

  Camera camera_[kCameras];
  Config context_[2];
  uint8_t context_index_ = 1;
  uint32_t frames_accepted_ = 0;

  bool init_done_ = false;
  bool enable_ = false;
  bool ctrl_enable_bit_ = false;
  bool aborting_ = false;
  std::deque<Flight> in_flight_;
  std::deque<Flight> dropped_;
  Stamp newest_stamp_;

  // Camera order since reset, enable or abort for the sweep rule
  int previous_camera_ = -1;
  bool camera_seen_[kCameras] = {};
  Sweep newest_sweep_;
  bool newest_sweep_valid_ = false;
  uint32_t sweeps_started_ = 0;
  std::function<void(const Sweep*)> sweep_listener_;

  uint32_t irq_enable_ = kFatalCauses;
  uint32_t watchdog_ = 0x02000000;
  uint32_t abort_limit_ = 0x00010000;
  uint32_t bus_timeout_ = 4096;
  uint32_t err_status_ = 0;
  uint32_t err_cause_ = 0;
  uint32_t err_frame_ = 0;
  uint32_t err_line_ = 0;
  uint32_t counter_[reg::kCounters] = {};

  Rules rules_;
};

}  // namespace da
