// Types shared by the 5 x 5 window and the units that read it.
package da_window_pkg;

  import da_pkg::*;

  // WINDOW GEOMETRY
  localparam int unsigned WIN_ROWS = 5;  // dy = -2 .. 2
  localparam int unsigned WIN_COLS = 6;  // x - 2 of lane 0 .. x + 2 of lane 1
  localparam int unsigned STORE_ROWS = 4;

  // Row k is dy = k - 2, and lane l reads columns l .. l + 4 (dx = j - l - 2).
  typedef hdr_t [WIN_ROWS-1:0][WIN_COLS-1:0] window_t;
  typedef hdr_t [WIN_ROWS-1:0][LANES-1:0] column_t;

  // Where the centre row sits against the top and bottom frame edges.
  typedef enum logic [2:0] {
    ROW_NONE = 3'd0,  // no centre row yet, nothing to emit
    ROW_TOP0 = 3'd1,  // centre row 0
    ROW_TOP1 = 3'd2,  // centre row 1
    ROW_MID  = 3'd3,
    ROW_BOT0 = 3'd4,  // centre row H - 2, first generated row
    ROW_BOT1 = 3'd5   // centre row H - 1, second generated row
  } row_kind_e;

  // Carried through the line store beside each beat.
  typedef struct packed {
    stamp_t stamp;
    row_kind_e kind;
    logic odd_row;  // centre row is odd
    logic first;  // first beat of the row
    logic eol;
  } win_side_t;

  typedef struct packed {
    mark_t  mark;
    stamp_t stamp;
    logic   odd_row;
  } win_info_t;

  localparam int unsigned SIDE_W = $bits(win_side_t);

endpackage
