// Shared widths, word formats, beat formats and configuration layout.
package da_pkg;

  // FRAME GEOMETRY
  localparam int unsigned MAX_WIDTH = 3840;
  localparam int unsigned MAX_HEIGHT = 2160;
  localparam int unsigned MIN_WIDTH = 64;
  localparam int unsigned MIN_HEIGHT = 16;
  localparam int unsigned LANES = 2;  // pixels per beat
  localparam int unsigned MAX_BEATS = MAX_WIDTH / LANES;
  localparam int unsigned COL_W = 12;
  localparam int unsigned ROW_W = 12;
  localparam int unsigned BEAT_W = 11;  // beat index within a row
  localparam int unsigned EXPOSURES = 4;  // exposure lanes; a three-exposure frame leaves lane 3 idle
  localparam int unsigned EXP_IDX_W = 2;
  localparam int unsigned MAX_STAGGER = 16;
  localparam int unsigned STAGGER_W = 5;
  localparam int unsigned CAMERAS = 2;
  localparam int unsigned TUSER_W = 1 + EXP_IDX_W + 1;  // {camera, exposure, frame start}

  typedef logic [COL_W-1:0] col_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BEAT_W-1:0] beat_idx_t;

  typedef enum logic [1:0] {
    CFA_RGGB = 2'd0,
    CFA_GRBG = 2'd1,
    CFA_GBRG = 2'd2,
    CFA_BGGR = 2'd3
  } cfa_e;

  // Colour filter pattern of a camera, PATTERN[1:0]; code 3 runs as Bayer
  typedef enum logic [1:0] {
    PATTERN_BAYER    = 2'd0,
    PATTERN_RGBIR_2  = 2'd1,
    PATTERN_RGBIR_4  = 2'd2,
    PATTERN_RESERVED = 2'd3
  } pattern_e;

  // Channel of a mosaic site; also the black-level slot and LSC grid of a 4x4 RGB-IR site
  typedef enum logic [1:0] {
    CH_R  = 2'd0,
    CH_G  = 2'd1,
    CH_IR = 2'd2,
    CH_B  = 2'd3
  } colour_e;

  // SEC-DED GEOMETRY
  // Hamming code with check bits at power-of-two positions and the overall
  // parity in bit 0 of the codeword.
  function automatic int unsigned secded_checks(input int unsigned data_bits);
    int unsigned checks;
    checks = 1;
    while ((1 << checks) < data_bits + checks + 1) checks++;
    return checks;
  endfunction

  function automatic int unsigned secded_width(input int unsigned data_bits);
    return data_bits + secded_checks(data_bits) + 1;
  endfunction

  typedef struct packed {
    logic corrected;      // single error repaired
    logic uncorrectable;  // double or worse
  } ecc_status_t;

  // ELASTIC BUFFER WORDS
  // A beat is cut into pairs of equal codewords of at most 57 data bits, so
  // that a codeword fits 64 bits and a pair array of 32 words stays within
  // the 4,096 bits that synthesis builds as one memory.
  localparam int unsigned ELASTIC_CODE_DATA_W = 57;

  function automatic int unsigned elastic_pairs(input int unsigned width);
    return (width + 2 * ELASTIC_CODE_DATA_W - 1) / (2 * ELASTIC_CODE_DATA_W);
  endfunction

  function automatic int unsigned elastic_data_width(input int unsigned width);
    return (width + 2 * elastic_pairs(width) - 1) / (2 * elastic_pairs(width));
  endfunction

  // RAW PIXELS
  localparam int unsigned RAW_W = 12;
  localparam int unsigned RAW_CODE_W = 18;  // SEC-DED (18,12)
  localparam int unsigned POOL_WORD_W = 2 * RAW_CODE_W;

  typedef logic [RAW_W-1:0] raw_t;

  typedef struct packed {
    logic flag;   // uncorrectable in storage
    raw_t value;
  } raw_px_t;

  // HDR SAMPLE
  localparam int unsigned EXPONENT_W = 4;
  localparam int unsigned MANTISSA_W = 11;
  localparam int unsigned LIN_W = 26;  // u20.6 linear value
  localparam int unsigned LIN_FRAC_W = 6;
  localparam int unsigned HDR_W = 2 + EXPONENT_W + MANTISSA_W;

  typedef enum logic [1:0] {
    CLS_VALID     = 2'd0,
    CLS_SATURATED = 2'd1,
    CLS_CONCEALED = 2'd2,
    CLS_INVALID   = 2'd3
  } px_class_e;

  typedef struct packed {
    px_class_e cls;
    logic [EXPONENT_W-1:0] exponent;
    logic [MANTISSA_W-1:0] mantissa;
  } hdr_t;

  typedef logic [LIN_W-1:0] lin_t;

  localparam lin_t LIN_MAX = lin_t'(4095) << 14;

  // Wide value W of a sample, u20.14
  localparam int unsigned GUARD_W = 8;
  localparam int unsigned WIDE_W = LIN_W + GUARD_W;

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [$clog2(WIDE_W)-1:0] lead_t;

  // Decoded pixel, as the line store hands it to the windows
  typedef struct packed {
    px_class_e cls;
    wide_t     wide;  // W
    lin_t      lin;   // L = (W + 128) >> 8
  } tap_t;

  // Pipeline depth of the sample decoder (da_sample_dec) and encoder (da_sample_enc).
  localparam int unsigned SAMPLE_DEC_LAT = 3;
  localparam int unsigned SAMPLE_ENC_LAT = 7;

  // Beat latency of the line store, which hands out decoded taps.
  localparam int unsigned LINE_STORE_LAT = SAMPLE_DEC_LAT + 5;

  // PROTECTED AND REFERENCE WORDS
  localparam int unsigned PROT_W = 24;
  localparam int unsigned HIST_W = 3;
  localparam int unsigned REF_CHECK_W = 5;  // rows beside the two mantissa parity rows
  localparam int unsigned REF_W = PROT_W + HIST_W + REF_CHECK_W;

  typedef logic [PROT_W-1:0] prot_word_t;
  typedef logic [REF_W-1:0] ref_word_t;

  typedef struct packed {
    logic corrected;      // exponent or class repaired
    logic head_fail;      // exponent or class uncorrectable
    logic mantissa_fail;  // either mantissa parity failed
  } prot_status_t;

  typedef struct packed {
    logic corrected;  // head, mantissa or history repaired
    logic broken;     // head uncorrectable
    logic flagged;    // mantissa and history uncorrectable
  } ref_status_t;

  // Mantissa-and-history code of the reference word. Rows 0 and 1 are the
  // protected word's even and odd mantissa parity, rows 2 to 6 the check bits
  // in word bits [31:27]. Every column has odd weight, so the code is SEC-DED.
  localparam int unsigned REF_ROWS_W = REF_CHECK_W + 2;
  typedef logic [REF_ROWS_W-1:0] ref_column_t;

  localparam ref_column_t [MANTISSA_W-1:0] REF_MANTISSA_COLUMN = '{
      7'b0010101,  // m[10]
      7'b0011010,  // m[9]
      7'b1100001,  // m[8]
      7'b1010010,  // m[7]
      7'b0011001,  // m[6]
      7'b1001010,  // m[5]
      7'b1000101,  // m[4]
      7'b0101010,  // m[3]
      7'b0110001,  // m[2]
      7'b0100110,  // m[1]
      7'b0001101  // m[0]
  };

  localparam ref_column_t [HIST_W-1:0] REF_HISTORY_COLUMN = '{
      7'b0111000,  // h[2]
      7'b1010100,  // h[1]
      7'b1100100  // h[0]
  };

  // FRAME-START STAMP
  typedef enum int unsigned {
    TBL_LSC   = 0,
    TBL_GHOST = 1,
    TBL_SDN   = 2,
    TBL_TONE  = 3,
    TBL_NOISE = 4,
    TBL_IR    = 5
  } table_e;

  localparam int unsigned TABLES = 6;
  localparam int unsigned FRAME_TAG_W = 4;

  // Every table has two banks per camera; physical bank 2 * camera + bank.
  localparam int unsigned TABLE_BANKS = 2 * CAMERAS;

  typedef logic [$clog2(TABLE_BANKS)-1:0] table_bank_t;

  typedef struct packed {
    logic                   camera;      // camera of the frame
    logic [FRAME_TAG_W-1:0] tag;         // accepted frame count, low bits
    logic                   ctx;         // active scalar context
    logic [TABLES-1:0]      bank;        // the camera's active bank per table
    logic                   ref_read;    // reference buffer the frame reads
    logic                   ref_write;   // reference buffer the frame writes
    logic                   no_history;  // temporal history unusable
    logic                   ir_plane;    // IR plane written: IR enable and an RGB-IR pattern
  } stamp_t;

  // A caller passes the whole stamp, of which only the camera and one bank bit are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic table_bank_t table_bank(input stamp_t stamp, input table_e table_id);
    return table_bank_t'({stamp.camera, stamp.bank[table_id]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic sof;  // first beat of the frame, stamp valid
    logic eol;  // last beat of a row
    logic eof;  // last beat of the frame
  } mark_t;

  // BEATS BETWEEN UNITS
  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    raw_px_t [EXPOSURES-1:0][LANES-1:0] px;  // [exposure][lane]
  } raw_beat_t;

  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    hdr_t [LANES-1:0] px;
  } hdr_beat_t;

  typedef struct packed {
    lin_t r;
    lin_t g;
    lin_t b;
  } rgb_lin_t;

  // IR sample of the beat's IR site, on rows that hold IR sites of an RGB-IR frame
  typedef struct packed {
    logic valid;
    lin_t value;
  } ir_lin_t;

  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    rgb_lin_t [LANES-1:0] px;
    ir_lin_t ir;
  } rgb_beat_t;

  // Demosaic output: R, G, B and the IR estimate at every pixel
  typedef struct packed {
    lin_t r;
    lin_t g;
    lin_t b;
    lin_t ir;
    logic ir_saturated;  // the IR estimate took a saturated tap
  } rgbi_lin_t;

  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    rgbi_lin_t [LANES-1:0] px;
    ir_lin_t ir;
  } rgbi_beat_t;

  // REFERENCE BEATS
  // Rows of a column: 0 is the row above the output row, 1 the output row, 2 the row below.
  localparam int unsigned REF_ROWS = 3;

  typedef struct packed {
    mark_t                               mark;    // position of the output beat
    logic [REF_ROWS-1:0][LANES-1:0]      usable;  // tile read without fallback
    ref_word_t [REF_ROWS-1:0][LANES-1:0] word;
  } ref_col_t;

  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    ref_word_t [LANES-1:0] word;
  } ref_beat_t;

  localparam int unsigned REF_TILE_PX = 16;  // pixels per read burst
  localparam int unsigned REF_READS_MAX = 16;  // read bursts in flight
  localparam int unsigned REF_BURST_BEATS = 16;  // beats per full write burst

  localparam int unsigned DISP_W = 12;

  typedef struct packed {
    logic [DISP_W-1:0] r;
    logic [DISP_W-1:0] g;
    logic [DISP_W-1:0] b;
  } rgb_disp_t;

  localparam int unsigned OUT_SAMPLE_W = 10;

  typedef struct packed {
    logic valid;
    logic [OUT_SAMPLE_W-1:0] value;
  } ir_out_t;

  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    rgb_disp_t [LANES-1:0] px;
    ir_out_t ir;
  } disp_beat_t;

  // FAULTS
  typedef enum logic [4:0] {
    CAUSE_LINE_LENGTH          = 5'd0,
    CAUSE_LINE_ORDER           = 5'd1,
    CAUSE_EXPOSURE_INDEX       = 5'd2,
    CAUSE_CAMERA_INDEX         = 5'd3,
    CAUSE_FRAME_START          = 5'd4,
    CAUSE_BEAT_GAP             = 5'd5,
    CAUSE_POOL_OVERFLOW        = 5'd6,
    CAUSE_OUT_WRITE            = 5'd7,
    CAUSE_TABLE_FATAL          = 5'd8,
    CAUSE_BUFFER_UNCORRECTABLE = 5'd9,
    CAUSE_WATCHDOG             = 5'd10,
    CAUSE_BUS_TIMEOUT          = 5'd11,
    CAUSE_BUS_HANG             = 5'd12,
    CAUSE_PIXEL_CORRECTED      = 5'd13,
    CAUSE_PIXEL_LOST           = 5'd14,
    CAUSE_TABLE_CORRECTED      = 5'd15,
    CAUSE_TABLE_UNUSED_BANK    = 5'd16,
    CAUSE_REF_READ             = 5'd17,
    CAUSE_REF_WRITE            = 5'd18
  } cause_e;

  localparam int unsigned CAUSES = 32;
  localparam int unsigned FATAL_CAUSE_COUNT = 13;
  localparam logic [CAUSES-1:0] FATAL_CAUSES = 32'h0000_1fff;

  // Bus timeout faults name the master in the exposure field and the channel in the line field.
  localparam logic [EXP_IDX_W-1:0] MASTER_OUT = 2'd0;
  localparam logic [EXP_IDX_W-1:0] MASTER_REF = 2'd1;

  typedef enum logic [2:0] {
    CHANNEL_AW = 3'd0,
    CHANNEL_W  = 3'd1,
    CHANNEL_B  = 3'd2,
    CHANNEL_AR = 3'd3,
    CHANNEL_R  = 3'd4
  } channel_e;

  localparam int unsigned TIMEOUT_W = 16;

  typedef logic [TIMEOUT_W-1:0] timeout_t;

  typedef struct packed {
    logic valid;
    cause_e cause;
    logic camera;  // aligner and table faults only
    logic [EXP_IDX_W-1:0] exposure;
    row_t line;
  } fault_t;

  // EVENT INCREMENTS, ONE CYCLE EACH
  localparam int unsigned EVENT_W = 4;  // up to 4 rows x 2 lanes of one kind per beat

  typedef logic [EVENT_W-1:0] event_count_t;

  typedef struct packed {
    event_count_t corrected;
    event_count_t concealed;
    event_count_t invalid;
  } store_events_t;

  typedef struct packed {
    event_count_t corrected;  // head, mantissa or history repaired
    event_count_t flagged;    // flagged or broken at use
  } ref_events_t;

  // Rest scrub report of the swept camera
  typedef struct packed {
    logic         camera;       // camera whose reference is swept
    event_count_t corrected;    // strobed words of a scrub W beat sent
    logic         sweep_done;   // a sweep completed
    logic         read_error;   // a scrub read burst had an error beat
    logic         write_error;  // a scrub write burst had an error response
  } scrub_events_t;

  typedef struct packed {
    event_count_t cache_flagged;  // words the cache code could not correct, at their last read
    logic fallback;     // a tile fell back
    logic read_error;   // a read burst had an error beat
    logic write_error;  // a write burst had an error response
    scrub_events_t scrub;
  } ref_dma_events_t;

  typedef struct packed {
    event_count_t align_corrected;
    event_count_t align_uncorrectable;
    event_count_t fe_corrected;
    event_count_t fe_uncorrectable;
    event_count_t dpc_replaced;
    event_count_t table_corrected;
    event_count_t ghost;
    store_events_t sdn_store;
    store_events_t dms_store;
    event_count_t chroma_corrected;
    event_count_t chroma_uncorrectable;
    store_events_t tnr_store;
    ref_events_t tnr_ref;
    ref_dma_events_t ref_dma;
  } events_t;

  // Protected buffer report, one per elastic or burst buffer and cycle.
  typedef struct packed {
    event_count_t corrected;      // codewords repaired
    logic         uncorrectable;  // a word passed on flagged
  } buffer_events_t;

  typedef enum int unsigned {
    BUF_FE    = 0,
    BUF_MERGE = 1,
    BUF_TNR   = 2,
    BUF_SDN   = 3,
    BUF_DMS   = 4,
    BUF_CCM   = 5,
    BUF_TONE  = 6,
    BUF_OUT   = 7,
    BUF_STATS = 8
  } buffer_source_e;

  localparam int unsigned BUFFER_SOURCES = 9;

  function automatic buffer_events_t buffer_from_ecc(input ecc_status_t status);
    buffer_events_t events;
    events.corrected = event_count_t'(status.corrected);
    events.uncorrectable = status.uncorrectable;
    return events;
  endfunction

  // TABLE ACCESS FROM THE REGISTER FILE
  localparam int unsigned TABLE_ADDR_W = 12;  // the statistics windows take 2,304 indices

  typedef struct packed {
    logic valid;
    logic write;
    logic camera;  // APB window
    logic bank;
    logic [TABLE_ADDR_W-1:0] index;
    logic [31:0] wdata;
  } table_req_t;

  typedef struct packed {
    logic        ready;  // request taken, rdata valid for reads
    logic [31:0] rdata;
  } table_rsp_t;

  typedef struct packed {
    logic        ready;  // read done, rdata valid
    logic        error;  // uncorrectable codeword in the word read
    logic [31:0] rdata;
  } result_rsp_t;

  // STATISTICS AND ZONE GAINS
  localparam int unsigned ZONES_X = 16;
  localparam int unsigned ZONES_Y = 16;
  localparam int unsigned ZONES = ZONES_X * ZONES_Y;
  localparam int unsigned ZONE_IDX_W = $clog2(ZONES);
  localparam int unsigned HIST_BINS = 256;
  localparam int unsigned HIST_COUNT_W = 23;
  localparam int unsigned STATS_SUM_W = 32;
  localparam int unsigned STATS_COUNT_W = 17;
  localparam int unsigned ZONE_VALUES = 7;  // RSUM, GSUM, BSUM, AWB_COUNT, YSUM, PIXELS, GAIN
  localparam int unsigned ZONE_WORDS = 8;  // APB words per zone
  localparam int unsigned RESULT_ENTRIES = HIST_BINS + ZONES * ZONE_WORDS;  // window index space
  localparam int unsigned GAIN_W = 12;  // u4.8
  localparam int unsigned TARGET_W = 12;
  localparam int unsigned AWB_LEVEL_W = 16;

  typedef logic [ZONE_IDX_W-1:0] zone_t;
  typedef logic [GAIN_W-1:0] gain_t;

  // Zone grid along one axis
  localparam int unsigned ZONE_LOG_MIN = 5;  // zones of 32 pixels at code 0
  localparam int unsigned ZONE_GRID_W = $clog2(ZONES_X) + 1;

  typedef logic [ZONE_GRID_W-1:0] zone_grid_t;

  // Zones that cover size pixels at 32 << code pixels a zone, at most limit.
  function automatic zone_grid_t zone_grid(input logic [ROW_W-1:0] size, input logic [1:0] code,
                                           input zone_grid_t limit);
    logic [ROW_W:0] zones;
    zones = ({1'b0, size} + (ROW_W + 1)'((1 << (ZONE_LOG_MIN + 32'(code))) - 1)) >>
        (ZONE_LOG_MIN + 32'(code));
    return (zones > (ROW_W + 1)'(limit)) ? limit : zone_grid_t'(zones);
  endfunction

  localparam gain_t GAIN_UNITY = gain_t'(256);

  typedef enum int unsigned {
    ZV_RSUM      = 0,
    ZV_GSUM      = 1,
    ZV_BSUM      = 2,
    ZV_AWB_COUNT = 3,
    ZV_YSUM      = 4,
    ZV_PIXELS    = 5,
    ZV_GAIN      = 6
  } zone_value_e;

  // OUTPUT SIGNATURES
  typedef struct packed {
    logic [31:0] y;
    logic [31:0] uv;
    logic [31:0] ir;  // zero for a frame that writes no IR plane
  } plane_crc_t;

  // Lens-shading grid: per CFA channel, LSC_NODES x LSC_NODES nodes of u2.10.
  localparam int unsigned LSC_NODES = 17;
  localparam int unsigned LSC_ENTRIES = 4 * LSC_NODES * LSC_NODES;
  localparam int unsigned LSC_GAIN_W = 12;
  localparam int unsigned GHOST_ENTRIES = 32;
  localparam int unsigned GHOST_W = 16;
  localparam int unsigned SDN_ENTRIES = 16;
  localparam int unsigned SDN_W = 8;
  localparam int unsigned TONE_ENTRIES = 128;
  localparam int unsigned TONE_W = 12;
  localparam int unsigned IR_CURVE_ENTRIES = TONE_ENTRIES;  // the IR curve has the tone curve's form

  typedef logic [GHOST_ENTRIES-1:0][GHOST_W-1:0] ghost_lut_t;
  typedef logic [SDN_ENTRIES-1:0][SDN_W-1:0] sdn_lut_t;
  typedef logic [TONE_ENTRIES-1:0][TONE_W-1:0] tone_lut_t;

  // Reciprocal noise sigma of the temporal denoiser, indexed by the leading one of the level.
  localparam int unsigned NOISE_ENTRIES = 32;
  localparam int unsigned NOISE_W = 16;

  typedef logic [NOISE_ENTRIES-1:0][NOISE_W-1:0] noise_lut_t;

  // CONFIGURATION WORDS
  // Word i of the shadow set sits at byte address CFG_BASE + 4 * i.
  localparam logic [15:0] CFG_BASE = 16'h0100;
  localparam int unsigned CFG_WORDS = 61;

  typedef enum int unsigned {
    CW_FRAME_SIZE    = 0,
    CW_STAGGER       = 1,
    CW_GAP_LIMIT     = 2,
    CW_BLACK_0_01    = 3,
    CW_BLACK_0_23    = 4,
    CW_BLACK_1_01    = 5,
    CW_BLACK_1_23    = 6,
    CW_BLACK_2_01    = 7,
    CW_BLACK_2_23    = 8,
    CW_WHITE_01      = 9,
    CW_WHITE_2       = 10,
    CW_DPC           = 11,
    CW_LSC           = 12,
    CW_MERGE_RATIO   = 13,
    CW_MERGE_KNEE0   = 14,
    CW_MERGE_KNEE1   = 15,
    CW_MERGE_CTRL    = 16,
    CW_SDN_CTRL      = 17,
    CW_CCM_0         = 18,
    CW_CCM_1         = 19,
    CW_CCM_2         = 20,
    CW_CCM_3         = 21,
    CW_CCM_4         = 22,
    CW_CCM_OFF_0     = 23,
    CW_CCM_OFF_1     = 24,
    CW_TONE_CTRL     = 25,
    CW_YUV_0         = 26,
    CW_YUV_1         = 27,
    CW_YUV_2         = 28,
    CW_YUV_3         = 29,
    CW_YUV_4         = 30,
    CW_YUV_OFF_0     = 31,
    CW_YUV_OFF_1     = 32,
    CW_Y_BASE_LO     = 33,
    CW_Y_BASE_HI     = 34,
    CW_UV_BASE_LO    = 35,
    CW_UV_BASE_HI    = 36,
    CW_STRIDE        = 37,
    CW_TNR_CTRL      = 38,
    CW_TNR_RAMP      = 39,
    CW_REF_BASE_0_LO = 40,
    CW_REF_BASE_0_HI = 41,
    CW_REF_BASE_1_LO = 42,
    CW_REF_BASE_1_HI = 43,
    CW_REF_STRIDE    = 44,
    CW_TONE_GRID     = 45,
    CW_LTM_TARGET    = 46,
    CW_LTM_LIMIT     = 47,
    CW_STATS_AWB     = 48,
    CW_EXPOSURES     = 49,
    CW_MERGE_RATIO3  = 50,
    CW_BLACK_3_01    = 51,
    CW_BLACK_3_23    = 52,
    CW_WHITE_3       = 53,
    CW_MERGE_KNEE2   = 54,
    CW_PATTERN       = 55,
    CW_CCM_IR_0      = 56,
    CW_CCM_IR_1      = 57,
    CW_IR_BASE_LO    = 58,
    CW_IR_BASE_HI    = 59,
    CW_IR_PLANE      = 60
  } cfg_word_e;

  typedef logic [CFG_WORDS-1:0][31:0] cfg_words_t;

  typedef struct packed {
    logic [COL_W-1:0] width;
    logic [ROW_W-1:0] height;
    cfa_e cfa;
    logic four_exposures;  // EXPOSURES reads 4
    pattern_e pattern;  // PATTERN_RESERVED never leaves cfg_from_words
    logic [3:0] phase;     // 2x2: {0, R and B swapped, row shift, column shift}; 4x4: {row, column shift}
  } frame_cfg_t;

  typedef struct packed {
    logic [STAGGER_W-1:0] d1;
    logic [STAGGER_W-1:0] d2;
    logic [STAGGER_W-1:0] d3;
    logic [15:0] gap_limit;  // cycles, zero disables
  } align_cfg_t;

  typedef struct packed {
    raw_t [EXPOSURES-1:0][3:0] black;  // [exposure][slot]: Bayer and 2x2 CFA phase, 4x4 colour_e
    raw_t [EXPOSURES-1:0] white;
    logic dpc_enable;
    raw_t dpc_threshold;
    logic lsc_enable;
    logic [2:0] lsc_cell_log2_x;
    logic [2:0] lsc_cell_log2_y;
  } fe_cfg_t;

  typedef struct packed {
    logic [15:0] ratio1;  // u8.8
    logic [15:0] ratio2;  // u8.8
    logic [15:0] ratio3;  // u8.8
    raw_t [2:0] knee;     // [exposure 0..2]
    logic [2:0][15:0] slope;
    logic ghost_enable;
  } merge_cfg_t;

  typedef struct packed {logic enable;} sdn_cfg_t;

  typedef struct packed {
    logic [2:0][3:0][15:0] coef;       // [row][col], s3.12; column 3 multiplies IR
    logic [2:0][15:0]      offset;     // signed, integer linear units
    logic                  ir_column;  // RGB-IR pattern: column 3 applies
  } ccm_cfg_t;

  typedef struct packed {
    logic                   enable;            // global curve
    logic                   local_enable;      // local tone mapping
    logic [1:0]             zone_width_code;   // zone width 32 << code
    logic [1:0]             zone_height_code;  // zone height 32 << code
    logic [TARGET_W-1:0]    target;            // target zone mean, integer linear units
    gain_t                  gain_min;
    gain_t                  gain_max;
    logic [AWB_LEVEL_W-1:0] awb_level;
  } tone_cfg_t;

  typedef struct packed {
    logic              enable;
    logic [HIST_W-1:0] hist_max;
    logic [15:0]       still;       // motion threshold T0
    logic [15:0]       slope;       // u8.8 weight per motion unit
    logic [1:0][39:0]  ref_base;    // [buffer]
    logic [15:0]       ref_stride;
  } tnr_cfg_t;

  typedef struct packed {
    logic [2:0][2:0][15:0] coef;       // [Y, U, V][R, G, B], s2.13
    logic [2:0][9:0]       offset;     // [Y, U, V]
    logic [39:0]           y_base;
    logic [39:0]           uv_base;
    logic [15:0]           y_stride;
    logic [15:0]           uv_stride;
    logic [39:0]           ir_base;
    logic [15:0]           ir_stride;
    logic                  ir_enable;  // IR_PLANE.enable; the stamp's ir_plane decides
  } out_cfg_t;

  typedef struct packed {
    frame_cfg_t frame;
    align_cfg_t align;
    fe_cfg_t fe;
    merge_cfg_t merge;
    sdn_cfg_t sdn;
    ccm_cfg_t ccm;
    tone_cfg_t tone;
    out_cfg_t out;
    tnr_cfg_t tnr;
  } cfg_t;

  function automatic cfg_t cfg_from_words(input cfg_words_t w);
    cfg_t c;
    c.frame.width = w[CW_FRAME_SIZE][11:0];
    c.frame.height = w[CW_FRAME_SIZE][27:16];
    c.frame.cfa = cfa_e'(w[CW_STAGGER][17:16]);
    c.frame.four_exposures = w[CW_EXPOSURES][2:0] == 3'd4;
    c.frame.pattern = pattern_e'(w[CW_PATTERN][1:0]);
    if (c.frame.pattern == PATTERN_RESERVED) c.frame.pattern = PATTERN_BAYER;
    c.frame.phase = w[CW_PATTERN][11:8];
    if (c.frame.pattern == PATTERN_RGBIR_2) c.frame.phase[3] = 1'b0;

    c.align.d1 = w[CW_STAGGER][4:0];
    c.align.d2 = w[CW_STAGGER][12:8];
    c.align.d3 = w[CW_STAGGER][28:24];
    c.align.gap_limit = w[CW_GAP_LIMIT][15:0];

    // Exposure 3's words follow the older set.
    for (int unsigned e = 0; e < EXPOSURES; e++) begin
      int unsigned low;
      low = (e == 3) ? CW_BLACK_3_01 : CW_BLACK_0_01 + 2 * e;
      c.fe.black[e][0] = w[low][11:0];
      c.fe.black[e][1] = w[low][27:16];
      c.fe.black[e][2] = w[low+1][11:0];
      c.fe.black[e][3] = w[low+1][27:16];
    end
    c.fe.white[0] = w[CW_WHITE_01][11:0];
    c.fe.white[1] = w[CW_WHITE_01][27:16];
    c.fe.white[2] = w[CW_WHITE_2][11:0];
    c.fe.white[3] = w[CW_WHITE_3][11:0];
    c.fe.dpc_threshold = w[CW_DPC][11:0];
    c.fe.dpc_enable = w[CW_DPC][31];
    c.fe.lsc_cell_log2_x = w[CW_LSC][2:0];
    c.fe.lsc_cell_log2_y = w[CW_LSC][10:8];
    c.fe.lsc_enable = w[CW_LSC][31];

    c.merge.ratio1 = w[CW_MERGE_RATIO][15:0];
    c.merge.ratio2 = w[CW_MERGE_RATIO][31:16];
    c.merge.ratio3 = w[CW_MERGE_RATIO3][15:0];
    c.merge.knee[0] = w[CW_MERGE_KNEE0][11:0];
    c.merge.slope[0] = w[CW_MERGE_KNEE0][31:16];
    c.merge.knee[1] = w[CW_MERGE_KNEE1][11:0];
    c.merge.slope[1] = w[CW_MERGE_KNEE1][31:16];
    c.merge.knee[2] = w[CW_MERGE_KNEE2][11:0];
    c.merge.slope[2] = w[CW_MERGE_KNEE2][31:16];
    c.merge.ghost_enable = w[CW_MERGE_CTRL][0];

    c.sdn.enable = w[CW_SDN_CTRL][0];

    for (int unsigned k = 0; k < 9; k++) begin
      c.ccm.coef[k/3][k%3] = k[0] ? w[CW_CCM_0+k/2][31:16] : w[CW_CCM_0+k/2][15:0];
      c.out.coef[k/3][k%3] = k[0] ? w[CW_YUV_0+k/2][31:16] : w[CW_YUV_0+k/2][15:0];
    end
    for (int unsigned row = 0; row < 3; row++) begin
      c.ccm.coef[row][3] = row[0] ? w[CW_CCM_IR_0][31:16] : w[CW_CCM_IR_0+row/2][15:0];
    end
    c.ccm.ir_column = c.frame.pattern != PATTERN_BAYER;
    c.ccm.offset[0] = w[CW_CCM_OFF_0][15:0];
    c.ccm.offset[1] = w[CW_CCM_OFF_0][31:16];
    c.ccm.offset[2] = w[CW_CCM_OFF_1][15:0];

    c.tone.enable = w[CW_TONE_CTRL][0];
    c.tone.local_enable = w[CW_TONE_CTRL][1];
    c.tone.zone_width_code = w[CW_TONE_GRID][1:0];
    c.tone.zone_height_code = w[CW_TONE_GRID][9:8];
    c.tone.target = w[CW_LTM_TARGET][11:0];
    c.tone.gain_min = w[CW_LTM_LIMIT][11:0];
    c.tone.gain_max = w[CW_LTM_LIMIT][27:16];
    c.tone.awb_level = w[CW_STATS_AWB][15:0];

    c.out.offset[0] = w[CW_YUV_OFF_0][9:0];
    c.out.offset[1] = w[CW_YUV_OFF_0][25:16];
    c.out.offset[2] = w[CW_YUV_OFF_1][9:0];
    c.out.y_base = {w[CW_Y_BASE_HI][7:0], w[CW_Y_BASE_LO]};
    c.out.uv_base = {w[CW_UV_BASE_HI][7:0], w[CW_UV_BASE_LO]};
    c.out.y_stride = w[CW_STRIDE][15:0];
    c.out.uv_stride = w[CW_STRIDE][31:16];
    c.out.ir_base = {w[CW_IR_BASE_HI][7:0], w[CW_IR_BASE_LO]};
    c.out.ir_stride = w[CW_IR_PLANE][15:0];
    c.out.ir_enable = w[CW_IR_PLANE][31];

    c.tnr.enable = w[CW_TNR_CTRL][0];
    c.tnr.hist_max = w[CW_TNR_CTRL][10:8];
    c.tnr.still = w[CW_TNR_RAMP][15:0];
    c.tnr.slope = w[CW_TNR_RAMP][31:16];
    c.tnr.ref_base[0] = {w[CW_REF_BASE_0_HI][7:0], w[CW_REF_BASE_0_LO]};
    c.tnr.ref_base[1] = {w[CW_REF_BASE_1_HI][7:0], w[CW_REF_BASE_1_LO]};
    c.tnr.ref_stride = w[CW_REF_STRIDE][15:0];
    return c;
  endfunction

  // CHANNEL OF A SITE
  // 2x2 cell G R / B IR and 4x4 tile B G R G / G IR G IR / R G B G / G IR G IR, shifted by the
  // phase; Bayer maps the CFA order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic colour_e site_channel(input frame_cfg_t frame, input logic [1:0] row,
                                           input logic [1:0] col);
    logic [1:0] r;
    logic [1:0] c;
    colour_e channel;
    unique case (frame.pattern)
      PATTERN_RGBIR_2: begin
        r = {1'b0, row[0] ^ frame.phase[1]};
        c = {1'b0, col[0] ^ frame.phase[0]};
        unique case ({
          r[0], c[0]
        })
          2'b00:   channel = CH_G;
          2'b01:   channel = frame.phase[2] ? CH_B : CH_R;
          2'b10:   channel = frame.phase[2] ? CH_R : CH_B;
          default: channel = CH_IR;
        endcase
      end
      PATTERN_RGBIR_4: begin
        r = row + frame.phase[3:2];
        c = col + frame.phase[1:0];
        if (r[0] && c[0]) channel = CH_IR;
        else if (r[0] != c[0]) channel = CH_G;
        else channel = (r[1] ^ c[1]) ? CH_R : CH_B;
      end
      default: begin
        r = {1'b0, row[0]};
        c = {1'b0, col[0]};
        unique case (2'(frame.cfa) ^ {r[0], c[0]})
          2'd0:    channel = CH_R;
          2'd3:    channel = CH_B;
          default: channel = CH_G;
        endcase
      end
    endcase
    return channel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
