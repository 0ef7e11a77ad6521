// Beat format between the front end and the HDR merge.
package da_fe_pkg;

  import da_pkg::*;

  localparam int unsigned LEVEL_W = RAW_W;
  localparam int unsigned SHADING_GAIN_W = 18;  // u2.16 shading gain
  localparam int unsigned GAIN_FRAC_W = 16;
  localparam int unsigned GAINED_W = LEVEL_W + SHADING_GAIN_W;  // u14.16

  // Window rows hold two beats per RAM word.
  localparam int unsigned STORE_WORDS = MAX_BEATS / 2;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_WORDS);
  localparam int unsigned STORE_ROWS = 4;

  // Lens-shading table: node rows split by parity over two RAMs, and a word
  // holds one node of a channel pair (A = channel 2h, B = channel 2h + 1).
  // Each RAM holds a block of node rows for every physical bank and pair.
  localparam int unsigned LSC_CHANNEL_ENTRIES = LSC_NODES * LSC_NODES;  // 289
  localparam int unsigned LSC_LAST_NODE = LSC_NODES - 1;
  localparam int unsigned LSC_EVEN_ROWS = (LSC_NODES + 1) / 2;  // 9
  localparam int unsigned LSC_ODD_ROWS = LSC_NODES / 2;  // 8
  localparam int unsigned LSC_BLOCKS = 2 * TABLE_BANKS;
  localparam int unsigned LSC_EVEN_WORDS = LSC_BLOCKS * LSC_EVEN_ROWS * LSC_NODES;  // 1,224
  localparam int unsigned LSC_ODD_WORDS = LSC_BLOCKS * LSC_ODD_ROWS * LSC_NODES;  // 1,088
  localparam int unsigned LSC_ADDR_W = $clog2(LSC_EVEN_WORDS);
  localparam int unsigned LSC_NODE_W = $clog2(LSC_NODES);
  localparam logic [LSC_GAIN_W-1:0] LSC_GAIN_DEFAULT = 12'h400;
  localparam int unsigned LSC_WEIGHT_W = 9;  // 0 .. 256
  localparam int unsigned LSC_ROW_GAIN_W = 20;  // V, u2.18

  typedef logic [LSC_ADDR_W-1:0] lsc_addr_t;
  typedef logic [LSC_NODE_W-1:0] lsc_node_t;
  typedef logic [LSC_GAIN_W-1:0] lsc_gain_t;
  typedef logic [LSC_WEIGHT_W-1:0] lsc_weight_t;
  typedef logic [LSC_ROW_GAIN_W-1:0] lsc_row_gain_t;
  typedef logic [TABLE_ADDR_W-1:0] lsc_entry_t;

  // Cell sizes of 2^1 to 2^8 pixels; the three-bit field gives 8 as 0.
  function automatic logic [3:0] lsc_cell_log2(input logic [2:0] field);
    return (field == 3'd0) ? 4'd8 : {1'b0, field};
  endfunction

  localparam logic [SHADING_GAIN_W-1:0] GAIN_ONE = SHADING_GAIN_W'(1) << GAIN_FRAC_W;

  // One window column of a lane: rows y - 2, y and y + 2.
  typedef struct packed {
    raw_t up;
    raw_t centre;
    raw_t down;
  } tap_column_t;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [SHADING_GAIN_W-1:0] shading_gain_t;
  typedef logic [GAINED_W-1:0] gained_t;

  typedef struct packed {
    logic    sat;     // raw code at or above the white level
    level_t  level;   // after the black level, before the gain
    gained_t gained;  // level times the shading gain
  } fe_px_t;

  typedef struct packed {
    mark_t mark;
    stamp_t stamp;
    fe_px_t [EXPOSURES-1:0][LANES-1:0] px;  // [exposure][lane]
  } fe_beat_t;

endpackage
