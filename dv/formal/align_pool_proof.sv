// The aligner's slot pool with free line traffic, following one slot through its owners.
module align_pool_proof
  import da_pkg::*;
  import da_align_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_all_abort,
    input pool_write_t check_pool_write,
    input logic        read_pool_four,
    input logic        read_pool_start,
    input logic        read_pool_issue,
    input beat_idx_t   read_pool_addr,
    input logic        read_pool_release,
    input slot_t       track_slot           // slot that is followed
);

  localparam int unsigned POSITION_W = SLOT_COUNT_W;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_RESERVED,
    SLOT_QUEUED,
    SLOT_READ
  } owner_e;

  logic                                    pool_check_reserved;
  logic                                    pool_check_settled;
  logic        [EXPOSURES-1:0]             pool_check_lines;
  logic                                    pool_read_ready;
  pool_word_t  [EXPOSURES-1:0]             pool_read_word;
  slot_mask_t                              pool_slot_read;
  slot_mask_t                              pool_slot_write;
  beat_idx_t                               pool_slot_read_addr;
  beat_idx_t                               pool_slot_write_addr;
  pool_word_t                              pool_slot_wdata;
  slot_mask_t                              pool_free_mask;
  logic                                    pool_reserve_valid;
  slot_count_t [EXPOSURES-1:0]             pool_queue_count;
  logic                                    pool_read_held;
  logic                                    pool_idle;

  da_align_pool u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_all_abort      (ctrl_all_abort),
      .check_pool_write    (check_pool_write),
      .pool_check_reserved (pool_check_reserved),
      .pool_check_settled  (pool_check_settled),
      .pool_check_lines    (pool_check_lines),
      .pool_read_ready     (pool_read_ready),
      .read_pool_four      (read_pool_four),
      .read_pool_start     (read_pool_start),
      .read_pool_issue     (read_pool_issue),
      .read_pool_addr      (read_pool_addr),
      .read_pool_release   (read_pool_release),
      .pool_read_word      (pool_read_word),
      .pool_slot_read      (pool_slot_read),
      .pool_slot_write     (pool_slot_write),
      .pool_slot_read_addr (pool_slot_read_addr),
      .pool_slot_write_addr(pool_slot_write_addr),
      .pool_slot_wdata     (pool_slot_wdata),
      .slot_pool_rdata     ('0),
      .pool_free_mask      (pool_free_mask),
      .pool_reserve_valid  (pool_reserve_valid),
      .pool_queue_count    (pool_queue_count),
      .pool_read_held      (pool_read_held),
      .pool_idle           (pool_idle)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // LINE TRAFFIC
  // One line is written at a time, all of one exposure, and a line starts
  // only on a reserved slot. A readout starts only on a complete line of
  // every exposure of its mode and is released once before the next one
  // starts. The mode is free between readouts and holds during one.
  logic      line_open;
  exposure_t line_exposure;
  logic      take;
  slot_t     tracked;
  logic      four_before;
  logic      held_before;
  logic      [EXPOSURES-1:0] needed;

  assign needed = {read_pool_four, {(EXPOSURES - 1) {1'b1}}};

  always_ff @(posedge clk) begin
    four_before <= read_pool_four;
    held_before <= pool_read_held && !read_pool_release;
  end

  assign take = check_pool_write.valid && !ctrl_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open <= 1'b0;
    end else if (ctrl_all_abort) begin
      line_open <= 1'b0;
    end else if (take) begin
      line_open <= !check_pool_write.last;
    end
  end

  always_ff @(posedge clk) begin
    if (take && check_pool_write.start) line_exposure <= check_pool_write.exposure;
  end

  always_ff @(posedge clk) if (!started) tracked <= track_slot;

  always_comb begin
    if (check_pool_write.valid) begin
      assume (check_pool_write.start == !line_open);
      assume (32'(check_pool_write.exposure) < EXPOSURES);
      if (check_pool_write.start) assume (pool_check_reserved);
      else assume (check_pool_write.exposure == line_exposure);
    end
    if (read_pool_start) assume (pool_read_ready && !pool_read_held && !ctrl_all_abort);
    if (read_pool_release) assume (pool_read_held && !read_pool_start);
    if (read_pool_issue) assume (pool_read_held);
    if (started && held_before) assume (read_pool_four == four_before);
    assume (32'(track_slot) < SLOTS);
    if (started) assume (track_slot == tracked);
  end

  // OWNER OF THE TRACKED SLOT
  // Reset and abort leave slot 0 reserved and the others free. A slot goes
  // from the free mask to the reservation, from there into
  // the queue of the line that takes it, to the readout when it reaches the
  // head of that queue, and back to the free mask when the readout ends.
  owner_e                                 owner;
  exposure_t                              owner_exposure;
  logic        [POSITION_W-1:0]           position;  // lines ahead in its queue
  slot_count_t [EXPOSURES-1:0]            queued;

  for (genvar e = 0; e < EXPOSURES; e++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued[e] <= '0;
      end else if (ctrl_all_abort) begin
        queued[e] <= '0;
      end else begin
        queued[e] <= queued[e]
            + slot_count_t'(take && check_pool_write.start && check_pool_write.exposure == exposure_t'(e))
            - slot_count_t'(read_pool_start && needed[e]);
      end
    end
  end

  logic free_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_before <= 1'b0;
    end else begin
      free_before <= pool_free_mask[track_slot];
    end
  end

  // A slot that left the free mask at the last edge is the reservation now.
  owner_e owner_now;

  assign owner_now = (owner == SLOT_FREE && free_before && !pool_free_mask[track_slot])
      ? SLOT_RESERVED : owner;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_all_abort) begin
      owner <= (track_slot == '0) ? SLOT_RESERVED : SLOT_FREE;
    end else begin
      owner <= owner_now;
      case (owner_now)
        SLOT_RESERVED: begin
          if (take && check_pool_write.start) begin
            owner          <= SLOT_QUEUED;
            owner_exposure <= check_pool_write.exposure;
            position       <= POSITION_W'(queued[check_pool_write.exposure])
                - POSITION_W'(read_pool_start && needed[check_pool_write.exposure]);
          end
        end
        SLOT_QUEUED: begin
          if (read_pool_start && needed[owner_exposure]) begin
            if (position == '0) owner <= SLOT_READ;
            else position <= position - 1'b1;
          end
        end
        SLOT_READ: begin
          if (read_pool_release) owner <= SLOT_FREE;
        end
        default: ;
      endcase
    end
  end

  // PROPERTIES
  // A slot that is owned is never in the free mask, so it cannot be handed
  // out again, and only a released readout frees it.
  always_comb begin
    if (started && rst_n && !ctrl_all_abort) begin
      for (int unsigned e = 0; e < EXPOSURES; e++) assert (pool_queue_count[e] == queued[e]);
      if (owner_now != SLOT_FREE) assert (!pool_free_mask[track_slot]);
      if (owner_now == SLOT_QUEUED) assert (32'(position) < 32'(queued[owner_exposure]));
      if (owner_now != SLOT_READ) assert (!pool_slot_read[track_slot]);
      if (owner_now == SLOT_READ && read_pool_issue) assert (pool_slot_read[track_slot]);
      if (owner_now == SLOT_READ || owner_now == SLOT_FREE) assert (!pool_slot_write[track_slot]);
    end
  end

  // A slot leaves the free mask only to become the reservation.
  always_comb begin
    if (started && rst_n && !ctrl_all_abort && owner == SLOT_FREE && free_before
        && !pool_free_mask[track_slot]) begin
      assert (pool_reserve_valid);
    end
  end
`endif

endmodule
