// Types shared by the pixel windows and the units that read them.
package da_window_pkg;

  import da_pkg::*;

  // Rows generated after the end of a frame, up to two for a 5 x 5 window.
  localparam int unsigned FLUSH_W = 2;

  typedef logic [FLUSH_W-1:0] flush_t;

  // Carried through the line store beside each beat.
  typedef struct packed {
    stamp_t stamp;
    logic   emits;    // the beat completes an output beat
    logic   top;      // centre row 0
    logic   last;     // centre row H - 1
    flush_t flush;    // generated rows so far, 0 for a row of the frame
    logic   odd_row;  // centre row is odd
    logic   first;    // first beat of the row
    logic   eol;
  } win_side_t;

  typedef struct packed {
    mark_t  mark;
    stamp_t stamp;
    logic   odd_row;
  } win_info_t;

  localparam int unsigned SIDE_W = $bits(win_side_t);

endpackage
