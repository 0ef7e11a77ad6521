// Types shared by the temporal denoiser's window and blend.
package da_tnr_pkg;

  import da_pkg::*;

  localparam int unsigned TAP_ROWS = 3;  // dy = -1 .. 1
  localparam int unsigned TAP_COLS = 3;  // dx = -1 .. 1

  // Reference-word decode and sample decode of a column.
  localparam int unsigned REF_DECODE_LAT = 1 + SAMPLE_DEC_LAT;

  // Motion, weight and blend, the encoder and the output register.
  localparam int unsigned BLEND_LAT = 16 + SAMPLE_ENC_LAT + 1;

  // One reference word of a column after decoding. Every row gives its L and whether it is good,
  // the centre row the rest as well.
  typedef struct packed {
    lin_t              lin;
    logic              good;       // usable, neither broken nor flagged, class not invalid
    wide_t             wide;
    logic              saturated;
    logic              trusted;    // usable, neither broken nor flagged
    logic [HIST_W-1:0] history;
  } ref_decoded_t;

  typedef struct packed {
    lin_t lin;
    logic invalid;
  } cur_tap_t;

  typedef struct packed {
    lin_t lin;
    logic good;  // usable, neither broken nor flagged, class not invalid
  } ref_tap_t;

  typedef struct packed {
    px_class_e cls;
    wide_t     wide;
  } cur_centre_t;

  typedef struct packed {
    wide_t             wide;
    logic              saturated;
    logic              trusted;    // usable, neither broken nor flagged
    logic [HIST_W-1:0] history;
  } ref_centre_t;

  // Taps of one output pixel, [row][dx + 1].
  typedef struct packed {
    cur_tap_t [TAP_ROWS-1:0][TAP_COLS-1:0] cur;
    ref_tap_t [TAP_ROWS-1:0][TAP_COLS-1:0] ref_tap;
    cur_centre_t                           cur_centre;
    ref_centre_t                           ref_centre;
  } pixel_window_t;

  typedef pixel_window_t [LANES-1:0] window_t;

  typedef struct packed {
    mark_t  mark;
    stamp_t stamp;
  } beat_info_t;

endpackage
