// Line slot bookkeeping: free mask, reservation, exposure queues and slot access.
module da_align_pool
  import da_pkg::*;
  import da_align_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // WRITE SIDE
    input  pool_write_t                 check_pool_write,
    output logic                        pool_check_reserved,
    output logic                        pool_check_settled,
    output logic        [EXPOSURES-1:0] pool_check_lines,

    // READ SIDE
    output logic                       pool_read_ready,
    input  logic                       read_pool_four,
    input  logic                       read_pool_start,
    input  logic                       read_pool_issue,
    input  beat_idx_t                  read_pool_addr,
    input  logic                       read_pool_release,
    output pool_word_t [EXPOSURES-1:0] pool_read_word,

    // SLOT RAMS
    output slot_mask_t             pool_slot_read,
    output slot_mask_t             pool_slot_write,
    output beat_idx_t              pool_slot_read_addr,
    output beat_idx_t              pool_slot_write_addr,
    output pool_word_t             pool_slot_wdata,
    input  pool_word_t [SLOTS-1:0] slot_pool_rdata,

    // OCCUPANCY
    output slot_mask_t                  pool_free_mask,
    output logic                        pool_reserve_valid,
    output slot_count_t [EXPOSURES-1:0] pool_queue_count,
    output logic                        pool_read_held,
    output logic                        pool_idle
);

  // Slot 0 is reserved straight out of reset and abort, so a frame start
  // can be taken in the first cycle that the stream is checked again.
  localparam slot_mask_t FREE_RESET = ~slot_mask_t'(1);

  slot_mask_t                  free_q;
  logic                        reserve_valid_q;
  slot_t                       reserve_slot_q;
  slot_t                       line_slot_q;
  slot_count_t [EXPOSURES-1:0] done_q;  // complete lines at the head of each queue
  logic                        read_held_q;
  slot_mask_t                  read_mask_q;
  slot_mask_t  [EXPOSURES-1:0] read_select_q;

  logic                        take;
  logic                        take_start;
  slot_t                       write_slot;
  pool_word_t                  write_word;
  logic                        refill;
  slot_t                       first_free;
  slot_mask_t                  refill_mask;
  slot_mask_t                  release_mask;
  slot_mask_t                  head_mask;
  logic        [EXPOSURES-1:0] line_end_pending;  // last beat of a line not yet complete
  logic        [EXPOSURES-1:0] line_waiting;  // complete line or line end on its way
  logic        [EXPOSURES-1:0] line_needed;  // exposures of the frame read next
  logic        [EXPOSURES-1:0] line_done;
  logic        [EXPOSURES-1:0] queue_pop;

  logic                        write_valid_s2;
  logic                        write_done_s2;
  exposure_t                   write_exposure_s2;
  slot_mask_t                  write_mask_s2;
  beat_idx_t                   write_addr_s2;
  pool_word_t                  write_word_s2;

  slot_t       [EXPOSURES-1:0] queue_head;
  /* verilator lint_off UNUSEDSIGNAL */  // pops wait for complete lines, and no queue exceeds the pool
  logic        [EXPOSURES-1:0] queue_valid;
  logic        [EXPOSURES-1:0] queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take         = check_pool_write.valid && !ctrl_all_abort;
  assign take_start   = take && check_pool_write.start;
  assign write_slot   = check_pool_write.start ? reserve_slot_q : line_slot_q;
  assign refill       = !reserve_valid_q && (free_q != '0);
  assign refill_mask  = refill ? slot_onehot(first_free) : '0;
  assign release_mask = read_pool_release ? read_mask_q : '0;

  always_comb begin
    first_free = '0;
    for (int unsigned slot = SLOTS; slot > 0; slot--) begin
      if (free_q[slot-1]) first_free = slot_t'(slot - 1);
    end
  end

  // FREE MASK AND RESERVATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q          <= FREE_RESET;
      reserve_valid_q <= 1'b1;
      reserve_slot_q  <= '0;
      line_slot_q     <= '0;
    end else if (ctrl_all_abort) begin
      free_q          <= FREE_RESET;
      reserve_valid_q <= 1'b1;
      reserve_slot_q  <= '0;
      line_slot_q     <= '0;
    end else begin
      free_q <= (free_q & ~refill_mask) | release_mask;
      if (refill) begin
        reserve_valid_q <= 1'b1;
        reserve_slot_q  <= first_free;
      end else if (take_start) begin
        reserve_valid_q <= 1'b0;
      end
      if (take_start) line_slot_q <= reserve_slot_q;
    end
  end

  // EXPOSURE QUEUES
  // Exposure 3 takes part only in the readouts of four-exposure frames.
  assign line_needed = {read_pool_four, {(EXPOSURES - 1) {1'b1}}};
  assign queue_pop   = read_pool_start ? line_needed : '0;

  for (genvar e = 0; e < EXPOSURES; e++) begin : g_queue
    da_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(SLOTS)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (ctrl_all_abort),
        .in_valid (take_start && check_pool_write.exposure == exposure_t'(e)),
        .in_ready (queue_ready[e]),
        .in_data  (reserve_slot_q),
        .out_valid(queue_valid[e]),
        .out_ready(queue_pop[e]),
        .out_data (queue_head[e]),
        .count    (pool_queue_count[e])
    );
  end

  // COMPLETE LINES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (ctrl_all_abort) begin
      done_q <= '0;
    end else begin
      for (int unsigned e = 0; e < EXPOSURES; e++) begin
        if (write_valid_s2 && write_done_s2 && write_exposure_s2 == exposure_t'(e)) begin
          done_q[e] <= done_q[e] + 1'b1 - slot_count_t'(queue_pop[e]);
        end else begin
          done_q[e] <= done_q[e] - slot_count_t'(queue_pop[e]);
        end
      end
    end
  end

  for (genvar e = 0; e < EXPOSURES; e++) begin : g_done
    assign line_done[e] = done_q[e] != '0;
  end

  assign pool_read_ready = &(line_done | ~line_needed);

  // WRITE PIPELINE
  da_ecc_pair_enc #(
      .DATA_W(RAW_W)
  ) u_enc (
      .data_a(check_pool_write.px[0]),
      .data_b(check_pool_write.px[1]),
      .word  (write_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s2 <= 1'b0;
      write_mask_s2  <= '0;
    end else begin
      write_valid_s2 <= take;
      write_mask_s2  <= take ? slot_onehot(write_slot) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      write_done_s2     <= check_pool_write.last;
      write_exposure_s2 <= check_pool_write.exposure;
      write_addr_s2     <= check_pool_write.index;
      write_word_s2     <= write_word;
    end
  end

  // An abort in the write cycle drops the beat, which no one will read.
  assign pool_slot_write      = ctrl_all_abort ? '0 : write_mask_s2;
  assign pool_slot_write_addr = write_addr_s2;
  assign pool_slot_wdata      = write_word_s2;

  // READ SLOTS
  always_comb begin
    head_mask = '0;
    for (int unsigned e = 0; e < EXPOSURES; e++) begin
      if (line_needed[e]) head_mask |= slot_onehot(queue_head[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held_q   <= 1'b0;
      read_mask_q   <= '0;
      read_select_q <= '0;
    end else if (ctrl_all_abort) begin
      read_held_q   <= 1'b0;
      read_mask_q   <= '0;
      read_select_q <= '0;
    end else if (read_pool_start) begin
      read_held_q <= 1'b1;
      read_mask_q <= head_mask;
      for (int unsigned e = 0; e < EXPOSURES; e++) begin
        read_select_q[e] <= line_needed[e] ? slot_onehot(queue_head[e]) : '0;
      end
    end else if (read_pool_release) begin
      read_held_q <= 1'b0;
    end
  end

  assign pool_slot_read      = (read_pool_issue && !ctrl_all_abort) ? read_mask_q : '0;
  assign pool_slot_read_addr = read_pool_addr;

  // READ DATA
  // The select of the previous line stays until the end of the cycle after
  // its last read, because a new line starts at the earliest in that cycle.
  // Exposure 3 has no select in a three-exposure line and reads as the zero
  // codeword, which decodes to a clean zero.
  pool_word_t [EXPOSURES-1:0] read_word;

  always_comb begin
    for (int unsigned e = 0; e < EXPOSURES; e++) begin
      read_word[e] = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        read_word[e] |= slot_pool_rdata[slot] & {POOL_WORD_W{read_select_q[e][slot]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    pool_read_word <= read_word;
  end

  // STATUS
  // With no slot left and no readout running, the complete counts only grow
  // by the line ends already in the write pipeline. Where those cannot give
  // every exposure of the frame read next a line, no readout can ever start
  // and the pool is settled at once, without waiting for the ends to land.
  // The checker adds its own line end to the lines reported here, so an
  // exposure that the frame does not need is reported as present.
  for (genvar e = 0; e < EXPOSURES; e++) begin : g_waiting
    assign line_end_pending[e] =
        (check_pool_write.valid && check_pool_write.last
         && check_pool_write.exposure == exposure_t'(e))
        || (write_valid_s2 && write_done_s2 && write_exposure_s2 == exposure_t'(e));
    assign line_waiting[e] = line_done[e] || line_end_pending[e] || !line_needed[e];
  end

  assign pool_check_reserved = reserve_valid_q;
  assign pool_check_settled = !reserve_valid_q && (free_q == '0) && !read_held_q
      && !(&line_waiting);
  assign pool_check_lines = line_waiting;
  assign pool_free_mask = free_q;
  assign pool_reserve_valid = reserve_valid_q;
  assign pool_read_held = read_held_q;
  assign pool_idle = (pool_queue_count == '0) && !read_held_q && !write_valid_s2
      && !check_pool_write.valid;

endmodule
