// Types shared by the temporal denoiser's window and blend.
package da_tnr_pkg;

  import da_pkg::*;

  localparam int unsigned TAP_ROWS = 3;  // dy = -1 .. 1
  localparam int unsigned TAP_COLS = 3;  // dx = -1 .. 1
  localparam int unsigned STORE_ROWS = 2;

  // Where the output row sits against the top and bottom frame edges.
  typedef enum logic [1:0] {
    ROW_NONE = 2'd0,  // input row 0, no output row yet
    ROW_TOP  = 2'd1,  // output row 0
    ROW_MID  = 2'd2,
    ROW_BOT  = 2'd3   // output row H - 1, from the flushed row
  } row_kind_e;

  // Carried through the line store beside each beat.
  typedef struct packed {
    stamp_t stamp;
    row_kind_e kind;
    logic first;  // first beat of the row
    logic eol;
    logic [REF_ROWS-1:0][LANES-1:0] usable;
    ref_word_t [REF_ROWS-1:0][LANES-1:0] word;
  } store_side_t;

  localparam int unsigned SIDE_W = $bits(store_side_t);

  typedef struct packed {
    stamp_t stamp;
    row_kind_e kind;
    logic first;
    logic eol;
  } position_t;

  typedef struct packed {
    lin_t lin;
    logic invalid;
  } cur_tap_t;

  typedef struct packed {
    lin_t lin;
    logic good;  // usable, neither broken nor flagged, class not invalid
  } ref_tap_t;

  typedef struct packed {
    hdr_t sample;
    wide_t wide;
  } cur_centre_t;

  typedef struct packed {
    wide_t             wide;
    logic              saturated;
    logic              trusted;    // usable, neither broken nor flagged
    logic [HIST_W-1:0] history;
  } ref_centre_t;

  // One beat position of both frames after decoding, rows 0 .. 2 = y - 1 .. y + 1.
  typedef struct packed {
    cur_tap_t [TAP_ROWS-1:0][LANES-1:0] cur;
    ref_tap_t [TAP_ROWS-1:0][LANES-1:0] ref_tap;
    cur_centre_t [LANES-1:0]            cur_centre;
    ref_centre_t [LANES-1:0]            ref_centre;
  } column_t;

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
