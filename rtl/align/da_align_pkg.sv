// Pool sizes and the types passed between the aligner's blocks.
package da_align_pkg;

  import da_pkg::*;

  // POOL GEOMETRY
  localparam int unsigned SLOTS = 57;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_DEPTH = MAX_BEATS;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  // Beats the output FIFO must hold while the read pipeline drains at full rate.
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [POOL_WORD_W-1:0] pool_word_t;
  typedef logic [EXP_IDX_W-1:0] exposure_t;

  // CHECKER TO POOL
  typedef struct packed {
    logic valid;
    logic start;  // first beat of a line, takes the reserved slot
    logic last;
    exposure_t exposure;
    beat_idx_t index;
    raw_t [LANES-1:0] px;
  } pool_write_t;

  // READ PIPELINE
  typedef struct packed {
    logic   valid;
    mark_t  mark;
    stamp_t stamp;
  } read_tag_t;

  function automatic slot_mask_t slot_onehot(input slot_t slot);
    return slot_mask_t'(1) << slot;
  endfunction

endpackage
