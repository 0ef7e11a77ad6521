// Types and constants shared by the statistics unit.
package da_stats_pkg;

  import da_pkg::*;

  localparam int unsigned LUMA_W = 20;  // integer linear units
  localparam int unsigned LUMA_ZONE_W = 16;  // luminance clamped for the zone sum
  localparam int unsigned COLOUR_W = LIN_W - LIN_FRAC_W;
  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned ZONE_AXIS_W = $clog2(ZONES_X);
  localparam int unsigned GRID_W = ZONE_AXIS_W + 1;  // 1 to 16 zones per axis
  localparam int unsigned VALUE_W = 32;  // one stored value
  localparam int unsigned VALUE_HALF_W = VALUE_W / 2;
  localparam int unsigned VALUE_CODE_W = secded_width(VALUE_HALF_W);
  localparam int unsigned VALUE_WORD_W = 2 * VALUE_CODE_W;
  localparam int unsigned RECORD_W = ZONE_VALUES * VALUE_WORD_W;
  localparam int unsigned RESULT_INDEX_W = $clog2(RESULT_ENTRIES);
  localparam int unsigned WORD_SELECT_W = $clog2(ZONE_WORDS);
  localparam int unsigned RCP_ENTRIES = 128;
  localparam int unsigned RCP_W = 16;
  localparam int unsigned PENDING_W = 2;

  typedef logic [VALUE_WORD_W-1:0] value_word_t;
  typedef value_word_t [ZONE_VALUES-1:0] record_word_t;  // value k in element k
  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [ZONE_AXIS_W-1:0] zone_axis_t;
  typedef logic [GRID_W-1:0] grid_t;

  // Frame settings, taken at the start-of-frame beat
  typedef struct packed {
    logic [1:0] width_code;
    logic [1:0] height_code;
    logic [AWB_LEVEL_W-1:0] awb_level;
    logic [TARGET_W-1:0] target;
    gain_t gain_min;
    gain_t gain_max;
    logic [COL_W-1:0] width;
    logic [ROW_W-1:0] height;
  } stats_cfg_t;

  // Sums of one zone
  typedef struct packed {
    logic [STATS_SUM_W-1:0]   rsum;
    logic [STATS_SUM_W-1:0]   gsum;
    logic [STATS_SUM_W-1:0]   bsum;
    logic [STATS_COUNT_W-1:0] awb_count;
    logic [STATS_SUM_W-1:0]   ysum;
    logic [STATS_COUNT_W-1:0] pixels;
  } zone_sums_t;

  // Contribution of one beat to its zone
  typedef struct packed {
    logic [COLOUR_W:0] r;
    logic [COLOUR_W:0] g;
    logic [COLOUR_W:0] b;
    logic [1:0] awb_count;
    logic [LUMA_ZONE_W:0] y;
  } beat_sums_t;

  // Reciprocal table, RCP[f] = floor(2^22 / (128 + f) + 1/2)
  function automatic logic [RCP_W-1:0] reciprocal(input int unsigned fraction);
    longint unsigned divisor;
    divisor = 64'(128 + fraction);
    return RCP_W'(((64'd1 << 23) + divisor) / (2 * divisor));
  endfunction

  function automatic logic [RCP_ENTRIES-1:0][RCP_W-1:0] reciprocal_table();
    logic [RCP_ENTRIES-1:0][RCP_W-1:0] table_value;
    for (int unsigned fraction = 0; fraction < RCP_ENTRIES; fraction++) begin
      table_value[fraction] = reciprocal(fraction);
    end
    return table_value;
  endfunction

endpackage
