// Geometry of the reference master, the tile cache and the write buffers.
package da_ref_pkg;

  import da_pkg::*;

  // BUS
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WORDS_PER_BEAT = DATA_W / REF_W;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BURST_LEN_W = $clog2(REF_BURST_BEATS);
  localparam int unsigned WRITES_MAX = 16;  // write bursts outstanding

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [BURST_LEN_W-1:0] burst_len_t;

  typedef struct packed {
    addr_t addr;
    burst_len_t len;
  } burst_t;

  // Owner of a read or write burst on the shared channels
  typedef enum logic {
    OWNER_FRAME = 1'b0,
    OWNER_SCRUB = 1'b1
  } owner_e;

  // TILE CACHE
  localparam int unsigned SLOTS = 4;
  localparam int unsigned TILE_BEATS = REF_TILE_PX / WORDS_PER_BEAT;
  localparam int unsigned TILE_BYTES = REF_TILE_PX * REF_W / 8;
  localparam int unsigned SLOT_DEPTH = MAX_WIDTH / WORDS_PER_BEAT;
  localparam int unsigned TILES_MAX = MAX_WIDTH / REF_TILE_PX;

  localparam int unsigned CACHE_CODE_W = secded_width(REF_W);
  localparam int unsigned CACHE_W = WORDS_PER_BEAT * CACHE_CODE_W;

  // Both mantissa parity rows set on an all-zero word, so its head is clean and
  // its mantissa-and-history code cannot be corrected.
  localparam ref_word_t FLAGGED_WORD = ref_word_t'(32'h00C0_0000);

  typedef logic [CACHE_CODE_W-1:0] cache_code_t;
  typedef logic [CACHE_W-1:0] cache_word_t;
  typedef logic [$clog2(SLOTS)-1:0] slot_t;
  typedef logic [$clog2(SLOT_DEPTH)-1:0] slot_addr_t;
  typedef logic [$clog2(TILES_MAX)-1:0] tile_t;
  typedef logic [$clog2(TILE_BEATS)-1:0] tile_beat_t;
  typedef logic [$clog2(REF_READS_MAX+1)-1:0] read_count_t;
  typedef logic [SLOTS-1:0][TILES_MAX-1:0] tile_flags_t;
  typedef logic [REF_ROWS-1:0][WORDS_PER_BEAT-1:0] cache_fail_t;  // cache code uncorrectable

  // FRAME OF THE READ SIDE
  localparam int unsigned PENDING_W = 2;  // frames started with writes pending

  typedef logic [PENDING_W-1:0] pending_t;

  typedef struct packed {
    logic use_reference;
    col_t width;
    row_t height;
    addr_t base;
    logic [15:0] stride;
  } read_frame_t;

  // REST SCRUB
  localparam int unsigned SCRUB_READS_MAX = 8;  // one buffer slot per read burst
  localparam int unsigned SCRUB_WRITES_MAX = 8;
  localparam int unsigned READ_OWNERS_MAX = REF_READS_MAX + SCRUB_READS_MAX;
  localparam int unsigned WRITE_ORDER_MAX = WRITES_MAX + SCRUB_WRITES_MAX;
  localparam int unsigned ROW_BEATS_W = $clog2(MAX_WIDTH / WORDS_PER_BEAT + 1);

  typedef logic [ROW_BEATS_W-1:0] row_beats_t;
  typedef logic [$clog2(SCRUB_READS_MAX)-1:0] scrub_slot_t;
  typedef logic [$clog2(SCRUB_READS_MAX+1)-1:0] scrub_count_t;
  typedef logic [WORDS_PER_BEAT-1:0] word_flags_t;

  // One buffered beat of a scrub burst with its corrected words
  typedef struct packed {
    word_flags_t corrected;
    data_t data;
  } scrub_beat_t;

  typedef struct packed {
    logic camera;
    addr_t base;
    logic [15:0] stride;
    col_t width;
    row_t height;
  } sweep_t;

endpackage
