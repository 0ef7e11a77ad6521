// Types shared by the pixel windows and the units that read them.
package da_window_pkg;

  import da_pkg::*;

  // Rows generated after the end of a frame, up to two for a 5 x 5 window.
  localparam int unsigned FLUSH_W = 2;

  typedef logic [FLUSH_W-1:0] flush_t;

  // Carried through the line store beside each beat.
  typedef struct packed {
    stamp_t     stamp;
    logic       emits;      // the beat completes an output beat
    logic       top;        // centre row 0
    logic       last;       // centre row H - 1
    flush_t     flush;      // generated rows so far, 0 for a row of the frame
    logic [1:0] row_phase;  // centre row mod 4
    logic       odd_beat;
    logic       first;      // first beat of the row
    logic       eol;
  } win_side_t;

  // Taps of a 5 x 5 window outside the frame, bit i for offset i - 2; a 3 x 3 window uses
  // bits 1 to 3.
  localparam int unsigned EDGE_TAPS = 5;

  typedef logic [EDGE_TAPS-1:0] edge_taps_t;

  typedef struct packed {
    mark_t                  mark;
    stamp_t                 stamp;
    logic                   odd_row;
    logic [1:0]             row_phase;    // centre row mod 4
    logic [1:0]             col_phase;    // lane 0 centre column mod 4, lane 1 one more
    edge_taps_t             row_outside;  // window rows outside the frame
    edge_taps_t [LANES-1:0] col_outside;  // window columns outside the frame, per lane
  } win_info_t;

  localparam int unsigned SIDE_W = $bits(win_side_t);

endpackage
