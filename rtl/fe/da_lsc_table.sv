// Lens-shading grid RAMs with init, register access and a pipelined scrubber.
module da_lsc_table
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // ROW FETCH, NEVER DELAYED
    input  logic              fetch_table_read,
    input  logic              fetch_table_odd_read,    // odd RAM too
    input  lsc_addr_t         fetch_table_even_addr,
    input  lsc_addr_t         fetch_table_odd_addr,
    input  lsc_entry_t        fetch_table_even_entry,  // entry of codeword A, for faults
    input  lsc_entry_t        fetch_table_odd_entry,
    input  table_bank_t       fetch_table_bank,
    output logic              table_fetch_valid,
    output lsc_gain_t   [1:0] table_fetch_even_gain,   // [codeword B, A]
    output lsc_gain_t   [1:0] table_fetch_odd_gain,

    // REGISTER FILE
    input  table_req_t                   regs_lsc_req,
    output table_rsp_t                   lsc_regs_rsp,
    output logic                         lsc_regs_init_done,
    input  logic       [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use,

    // REPAIRS AND FAULTS
    output event_count_t lsc_regs_table_corrected,
    output fault_t       table_fe_fault
);

  typedef logic [POOL_WORD_W-1:0] table_word_t;

  typedef enum logic [3:0] {
    TBL_INIT,
    TBL_IDLE,
    TBL_REGS_SPLIT,
    TBL_REGS_ROW,
    TBL_REGS_ADDR,
    TBL_REGS_READ,
    TBL_REGS_WAIT,
    TBL_REGS_CHECK,
    TBL_REGS_WRITE,
    TBL_REGS_DONE
  } table_state_e;

  localparam int unsigned ENTRIES = LSC_ENTRIES;
  localparam int unsigned ROW_RECIPROCAL = 241;  // floor(n * 241 / 4096) = n / 17 for n < 289
  localparam int unsigned ROW_RECIPROCAL_SHIFT = 12;
  localparam int unsigned QUEUE_DEPTH = 4;  // scrub words in flight, read to retired

  typedef logic [$clog2(QUEUE_DEPTH)-1:0] queue_index_t;
  typedef logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count_t;

  // Sweep position. Both RAMs are read at one address, which is a different node row in each.
  typedef struct packed {
    lsc_addr_t  addr;
    lsc_node_t  node;
    logic [3:0] even_half_row;
    logic [2:0] even_block;     // {physical bank, pair}
    logic [3:0] odd_half_row;
    logic [2:0] odd_block;
  } scrub_pos_t;

  // Word pair of one scrub read, [odd, even]
  typedef struct packed {
    lsc_addr_t         addr;
    logic              odd_read;
    lsc_entry_t [1:0]  entry;     // codeword A
    table_bank_t [1:0] bank;
  } scrub_tag_t;

  // Word pair waiting for its write-back or fault, [odd, even]
  typedef struct packed {
    lsc_addr_t         addr;
    table_word_t [1:0] word;
    lsc_entry_t [1:0]  entry;  // uncorrectable codeword
    table_bank_t [1:0] bank;
  } scrub_job_t;

  function automatic table_word_t codeword_mask(input logic odd);
    table_word_t mask;
    for (int unsigned bit_index = 0; bit_index < POOL_WORD_W; bit_index++) begin
      mask[bit_index] = bit_index[0] == odd;
    end
    return mask;
  endfunction

  localparam table_word_t MASK_A = codeword_mask(1'b0);
  localparam table_word_t MASK_B = codeword_mask(1'b1);

  // Entry of codeword A of node (i, 2m + odd) in pair h.
  function automatic lsc_entry_t entry_of(input logic pair, input logic [3:0] half_row,
                                          input logic odd, input lsc_node_t node);
    lsc_entry_t row;
    row = lsc_entry_t'({half_row, odd});
    return (pair ? lsc_entry_t'(2 * LSC_CHANNEL_ENTRIES) : '0) + (row << 4) + row +
        lsc_entry_t'(node);
  endfunction

  function automatic scrub_pos_t next_pos(input scrub_pos_t pos);
    scrub_pos_t next;
    next = pos;
    next.addr = pos.addr + 1'b1;
    next.node = pos.node + 1'b1;
    if (pos.node == lsc_node_t'(LSC_LAST_NODE)) begin
      next.node = '0;
      next.even_half_row = pos.even_half_row + 1'b1;
      next.odd_half_row = pos.odd_half_row + 1'b1;
      if (pos.even_half_row == 4'(LSC_EVEN_ROWS - 1)) begin
        next.even_half_row = '0;
        next.even_block = pos.even_block + 1'b1;
      end
      if (pos.odd_half_row == 4'(LSC_ODD_ROWS - 1)) begin
        next.odd_half_row = '0;
        next.odd_block = pos.odd_block + 1'b1;
      end
    end
    if (pos.addr == lsc_addr_t'(LSC_EVEN_WORDS - 1)) next = '0;
    return next;
  endfunction

  table_state_e state;

  // RAM PORTS
  logic even_en;
  logic even_we;
  lsc_addr_t even_addr;
  table_word_t even_wdata;
  logic odd_en;
  logic odd_we;
  lsc_addr_t odd_addr;
  table_word_t odd_wdata;
  table_word_t even_rdata;
  table_word_t odd_rdata;

  logic regs_ram;
  logic regs_write;
  logic scrub_free;
  logic scrub_write;
  logic scrub_read;

  // READ PIPELINE
  logic read_fetch_t1;
  logic read_even_t1;
  logic read_odd_t1;
  lsc_entry_t read_even_entry_t1;
  lsc_entry_t read_odd_entry_t1;
  table_bank_t read_bank_t1;
  logic read_fetch_t2;
  logic read_even_t2;
  logic read_odd_t2;
  lsc_entry_t read_even_entry_t2;
  lsc_entry_t read_odd_entry_t2;
  table_bank_t read_bank_t2;
  table_word_t raw_even_t2;
  table_word_t raw_odd_t2;
  lsc_gain_t [1:0] even_gain_t2;
  lsc_gain_t [1:0] odd_gain_t2;
  ecc_status_t [1:0] even_status_t2;
  ecc_status_t [1:0] odd_status_t2;

  // REGISTER PORT
  lsc_addr_t init_addr;
  logic [1:0] regs_channel;
  logic [8:0] regs_node;
  logic regs_outside;
  logic [4:0] regs_row;
  logic [4:0] regs_column;
  logic regs_odd;
  lsc_addr_t regs_addr;
  logic [31:0] regs_rdata;
  table_word_t held_word;
  logic held_odd;
  lsc_addr_t held_addr;
  table_word_t check_raw;
  lsc_gain_t [1:0] check_gain;
  ecc_status_t [1:0] check_status;
  lsc_gain_t [1:0] regs_encode_data;  // [codeword B, A]
  table_word_t regs_encode_word;
  table_word_t regs_other_mask;

  // SCRUB PIPELINE
  scrub_pos_t scrub_pos;
  scrub_tag_t scrub_tag;
  logic scrub_valid_t1;
  logic scrub_valid_t2;
  logic scrub_valid_t3;
  scrub_tag_t scrub_tag_t1;
  scrub_tag_t scrub_tag_t2;
  scrub_tag_t scrub_tag_t3;
  logic [1:0] scrub_live_t1;  // write-back still allowed, [odd, even]
  logic [1:0] scrub_live_t2;
  logic [1:0] scrub_live_t3;
  logic [1:0] cancel_t1;
  logic [1:0] cancel_t2;
  logic [1:0] cancel_t3;
  table_word_t [1:0] scrub_raw_t3;
  lsc_gain_t [1:0] scrub_even_gain_t3;
  lsc_gain_t [1:0] scrub_odd_gain_t3;
  ecc_status_t [1:0] scrub_even_status_t3;
  ecc_status_t [1:0] scrub_odd_status_t3;
  table_word_t [1:0] scrub_encode_word_t3;
  logic [1:0] scrub_corrected_t3;
  logic [1:0] scrub_bad_t3;
  logic [1:0] scrub_due_t3;
  scrub_job_t scrub_job_t3;
  logic scrub_push;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the testbench
  logic scrub_cancelled;  // a found repair dropped for a register write
  /* verilator lint_on UNUSEDSIGNAL */

  // RETIRE QUEUE
  scrub_job_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_DEPTH-1:0][1:0] queue_write;
  logic [QUEUE_DEPTH-1:0][1:0] queue_fault;
  logic [QUEUE_DEPTH-1:0][1:0] cancel_queue;
  queue_index_t queue_head;
  queue_index_t queue_tail;
  queue_count_t queue_count;
  logic [2:0] scrub_in_flight;
  scrub_job_t head;
  logic head_valid;
  logic [1:0] head_report;
  logic head_done;
  logic fetch_even_bad;
  logic fetch_odd_bad;

  // ARBITRATION
  // Fetch first, then the register port, then the scrubber, whose write-backs go before its
  // reads.
  assign regs_ram = state inside {TBL_REGS_READ, TBL_REGS_WRITE} && !fetch_table_read;
  assign regs_write = regs_ram && state == TBL_REGS_WRITE;
  assign scrub_free = state != TBL_INIT && !fetch_table_read && !regs_ram;
  assign scrub_in_flight = 3'(queue_count) + 3'(scrub_valid_t1) + 3'(scrub_valid_t2) +
      3'(scrub_valid_t3);
  assign scrub_write = scrub_free && head_valid && queue_write[queue_head] != '0;
  assign scrub_read = scrub_free && !scrub_write && scrub_in_flight < 3'(QUEUE_DEPTH);

  always_comb begin
    even_en = 1'b0;
    even_we = 1'b0;
    even_addr = scrub_pos.addr;
    even_wdata = head.word[0];
    odd_en = 1'b0;
    odd_we = 1'b0;
    odd_addr = scrub_pos.addr;
    odd_wdata = head.word[1];
    if (fetch_table_read) begin
      even_en = 1'b1;
      even_addr = fetch_table_even_addr;
      odd_en = fetch_table_odd_read;
      odd_addr = fetch_table_odd_addr;
    end else if (state == TBL_INIT) begin
      even_en = 1'b1;
      even_we = 1'b1;
      even_addr = init_addr;
      even_wdata = regs_encode_word;
      odd_en = init_addr < lsc_addr_t'(LSC_ODD_WORDS);
      odd_we = 1'b1;
      odd_addr = init_addr;
      odd_wdata = regs_encode_word;
    end else if (regs_ram) begin
      even_en = !held_odd;
      even_we = regs_write;
      even_addr = held_addr;
      even_wdata = held_word;
      odd_en = held_odd;
      odd_we = regs_write;
      odd_addr = held_addr;
      odd_wdata = held_word;
    end else if (scrub_write) begin
      even_en = queue_write[queue_head][0];
      even_we = 1'b1;
      even_addr = head.addr;
      odd_en = queue_write[queue_head][1];
      odd_we = 1'b1;
      odd_addr = head.addr;
    end else if (scrub_read) begin
      even_en = 1'b1;
      odd_en  = scrub_tag.odd_read;
    end
  end

  // Each word stays in one macro. Split over two, one flip in each could meet in one codeword and
  // leave it uncorrectable, which aborts every frame until software rewrites the table.
  da_ram_sp #(
      .WIDTH     (POOL_WORD_W),
      .DEPTH     (LSC_EVEN_WORDS),
      .WHOLE_WORD(1'b1)
  ) u_ram_even (
      .clk  (clk),
      .en   (even_en),
      .we   (even_we),
      .addr (even_addr),
      .wdata(even_wdata),
      .rdata(even_rdata)
  );

  da_ram_sp #(
      .WIDTH     (POOL_WORD_W),
      .DEPTH     (LSC_ODD_WORDS),
      .WHOLE_WORD(1'b1)
  ) u_ram_odd (
      .clk  (clk),
      .en   (odd_en),
      .we   (odd_we),
      .addr (odd_addr),
      .wdata(odd_wdata),
      .rdata(odd_rdata)
  );

  // READ RETURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fetch_t1 <= 1'b0;
      read_fetch_t2 <= 1'b0;
      table_fetch_valid <= 1'b0;
      read_even_t1 <= 1'b0;
      read_odd_t1 <= 1'b0;
      read_even_t2 <= 1'b0;
      read_odd_t2 <= 1'b0;
    end else begin
      read_fetch_t1 <= fetch_table_read && !ctrl_all_abort;
      read_fetch_t2 <= read_fetch_t1 && !ctrl_all_abort;
      table_fetch_valid <= read_fetch_t2 && !ctrl_all_abort;
      read_even_t1 <= even_en && !even_we;
      read_odd_t1 <= odd_en && !odd_we;
      read_even_t2 <= read_even_t1;
      read_odd_t2 <= read_odd_t1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_table_read) begin
      read_even_entry_t1 <= fetch_table_even_entry;
      read_odd_entry_t1 <= fetch_table_odd_entry;
      read_bank_t1 <= fetch_table_bank;
    end
    if (read_fetch_t1) begin
      read_even_entry_t2 <= read_even_entry_t1;
      read_odd_entry_t2 <= read_odd_entry_t1;
      read_bank_t2 <= read_bank_t1;
    end
    if (read_even_t1) raw_even_t2 <= even_rdata;
    if (read_odd_t1) raw_odd_t2 <= odd_rdata;
  end

  da_ecc_pair_dec #(
      .DATA_W(LSC_GAIN_W)
  ) u_dec_even (
      .word    (raw_even_t2),
      .data_a  (even_gain_t2[0]),
      .data_b  (even_gain_t2[1]),
      .status_a(even_status_t2[0]),
      .status_b(even_status_t2[1])
  );

  da_ecc_pair_dec #(
      .DATA_W(LSC_GAIN_W)
  ) u_dec_odd (
      .word    (raw_odd_t2),
      .data_a  (odd_gain_t2[0]),
      .data_b  (odd_gain_t2[1]),
      .status_a(odd_status_t2[0]),
      .status_b(odd_status_t2[1])
  );

  always_ff @(posedge clk) begin
    if (read_fetch_t2) begin
      table_fetch_even_gain <= even_gain_t2;
      table_fetch_odd_gain  <= odd_gain_t2;
    end
  end

  // REGISTER WORDS
  // The register port reads one RAM, so its return is picked by held_odd.
  assign check_raw = held_odd ? raw_odd_t2 : raw_even_t2;
  assign check_gain = held_odd ? odd_gain_t2 : even_gain_t2;
  assign check_status = held_odd ? odd_status_t2 : even_status_t2;
  assign regs_other_mask = regs_channel[0] ? MASK_A : MASK_B;

  // The other codeword is written from its corrected value, so that a write never puts back a
  // flip that the scrubber repaired after the register read.
  always_comb begin
    regs_encode_data = {LSC_GAIN_DEFAULT, LSC_GAIN_DEFAULT};
    if (state == TBL_REGS_CHECK) begin
      regs_encode_data[regs_channel[0]]  = regs_lsc_req.wdata[LSC_GAIN_W-1:0];
      regs_encode_data[!regs_channel[0]] = check_gain[!regs_channel[0]];
    end
  end

  da_ecc_pair_enc #(
      .DATA_W(LSC_GAIN_W)
  ) u_enc_regs (
      .data_a(regs_encode_data[0]),
      .data_b(regs_encode_data[1]),
      .word  (regs_encode_word)
  );

  // SEQUENCER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TBL_INIT;
      init_addr <= '0;
      lsc_regs_init_done <= 1'b0;
      held_odd <= 1'b0;
      held_addr <= '0;
    end else begin
      case (state)
        TBL_INIT: begin
          if (!fetch_table_read) begin
            init_addr <= init_addr + 1'b1;
            if (init_addr == lsc_addr_t'(LSC_EVEN_WORDS - 1)) begin
              lsc_regs_init_done <= 1'b1;
              state <= TBL_IDLE;
            end
          end
        end

        TBL_IDLE: if (regs_lsc_req.valid) state <= TBL_REGS_SPLIT;
        TBL_REGS_SPLIT: state <= TBL_REGS_ROW;
        TBL_REGS_ROW: state <= TBL_REGS_ADDR;

        TBL_REGS_ADDR: begin
          held_odd <= regs_odd;
          held_addr <= regs_addr;
          state <= regs_outside ? TBL_REGS_DONE : TBL_REGS_READ;
        end

        TBL_REGS_READ:  if (!fetch_table_read) state <= TBL_REGS_WAIT;
        TBL_REGS_WAIT:  state <= TBL_REGS_CHECK;
        TBL_REGS_CHECK: state <= regs_lsc_req.write ? TBL_REGS_WRITE : TBL_REGS_DONE;
        TBL_REGS_WRITE: if (!fetch_table_read) state <= TBL_REGS_DONE;
        TBL_REGS_DONE:  state <= TBL_IDLE;
        default:        state <= TBL_IDLE;
      endcase
    end
  end

  // REGISTER REQUEST SPLIT
  always_ff @(posedge clk) begin
    if (state == TBL_IDLE) begin
      regs_outside <= 32'(regs_lsc_req.index) >= ENTRIES;
      if (32'(regs_lsc_req.index) >= 3 * LSC_CHANNEL_ENTRIES) begin
        regs_channel <= 2'd3;
        regs_node <= 9'(32'(regs_lsc_req.index) - 3 * LSC_CHANNEL_ENTRIES);
      end else if (32'(regs_lsc_req.index) >= 2 * LSC_CHANNEL_ENTRIES) begin
        regs_channel <= 2'd2;
        regs_node <= 9'(32'(regs_lsc_req.index) - 2 * LSC_CHANNEL_ENTRIES);
      end else if (32'(regs_lsc_req.index) >= LSC_CHANNEL_ENTRIES) begin
        regs_channel <= 2'd1;
        regs_node <= 9'(32'(regs_lsc_req.index) - LSC_CHANNEL_ENTRIES);
      end else begin
        regs_channel <= 2'd0;
        regs_node <= 9'(regs_lsc_req.index);
      end
    end
    if (state == TBL_REGS_SPLIT) begin
      regs_row <= 5'((32'(regs_node) * ROW_RECIPROCAL) >> ROW_RECIPROCAL_SHIFT);
    end
    if (state == TBL_REGS_ROW) begin
      regs_column <= 5'(regs_node - ((9'(regs_row) << 4) + 9'(regs_row)));
      regs_odd <= regs_row[0];
    end
    if (state == TBL_REGS_CHECK) begin
      regs_rdata <= 32'(check_gain[regs_channel[0]]);
      // An uncorrectable neighbour is kept as read, so that its fault stays visible.
      held_word <= check_status[!regs_channel[0]].uncorrectable ?
          (regs_encode_word & ~regs_other_mask) | (check_raw & regs_other_mask) : regs_encode_word;
    end
  end

  // Node (i, j) of pair h and physical bank b sits at ((2b + h) * rows + j / 2) * 17 + i.
  always_comb begin
    logic [ 6:0] block;
    logic [10:0] row_base;
    block = 7'({regs_lsc_req.camera, regs_lsc_req.bank, regs_channel[1]});
    if (regs_odd) begin
      row_base = 11'(block << 3) + 11'(regs_row[4:1]);
    end else begin
      row_base = 11'(block << 3) + 11'(block) + 11'(regs_row[4:1]);
    end
    regs_addr = lsc_addr_t'((row_base << 4) + row_base + 11'(regs_column));
  end

  assign lsc_regs_rsp.ready = state == TBL_REGS_DONE;
  assign lsc_regs_rsp.rdata = regs_outside ? '0 : regs_rdata;

  // SCRUB READS
  // The sweep reads both RAMs at each address of the even RAM, the odd one while it has the word.
  always_comb begin
    scrub_tag.addr = scrub_pos.addr;
    scrub_tag.odd_read = scrub_pos.addr < lsc_addr_t'(LSC_ODD_WORDS);
    scrub_tag.entry[0] =
        entry_of(scrub_pos.even_block[0], scrub_pos.even_half_row, 1'b0, scrub_pos.node);
    scrub_tag.entry[1] =
        entry_of(scrub_pos.odd_block[0], scrub_pos.odd_half_row, 1'b1, scrub_pos.node);
    scrub_tag.bank[0] = scrub_pos.even_block[2:1];
    scrub_tag.bank[1] = scrub_pos.odd_block[2:1];
  end

  // A register write cancels the write-back of the same word in every stage and in the queue.
  function automatic logic [1:0] cancel_of(input logic write, input logic odd,
                                           input lsc_addr_t write_addr, input lsc_addr_t addr);
    return (write && addr == write_addr) ? (odd ? 2'b10 : 2'b01) : 2'b00;
  endfunction

  assign cancel_t1 = cancel_of(regs_write, held_odd, held_addr, scrub_tag_t1.addr);
  assign cancel_t2 = cancel_of(regs_write, held_odd, held_addr, scrub_tag_t2.addr);
  assign cancel_t3 = cancel_of(regs_write, held_odd, held_addr, scrub_tag_t3.addr);

  always_comb begin
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      cancel_queue[index] = cancel_of(regs_write, held_odd, held_addr, queue[index].addr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pos <= '0;
      scrub_valid_t1 <= 1'b0;
      scrub_valid_t2 <= 1'b0;
      scrub_valid_t3 <= 1'b0;
      scrub_live_t1 <= '0;
      scrub_live_t2 <= '0;
      scrub_live_t3 <= '0;
    end else begin
      if (scrub_read) scrub_pos <= next_pos(scrub_pos);
      scrub_valid_t1 <= scrub_read;
      scrub_valid_t2 <= scrub_valid_t1;
      scrub_valid_t3 <= scrub_valid_t2;
      scrub_live_t1  <= {scrub_tag.odd_read, 1'b1};
      scrub_live_t2  <= scrub_live_t1 & ~cancel_t1;
      scrub_live_t3  <= scrub_live_t2 & ~cancel_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) scrub_tag_t1 <= scrub_tag;
    if (scrub_valid_t1) scrub_tag_t2 <= scrub_tag_t1;
    if (scrub_valid_t2) begin
      scrub_tag_t3 <= scrub_tag_t2;
      scrub_raw_t3[0] <= raw_even_t2;
      scrub_even_gain_t3 <= even_gain_t2;
      scrub_even_status_t3 <= even_status_t2;
    end
    if (scrub_valid_t2 && scrub_tag_t2.odd_read) begin
      scrub_raw_t3[1] <= raw_odd_t2;
      scrub_odd_gain_t3 <= odd_gain_t2;
      scrub_odd_status_t3 <= odd_status_t2;
    end
  end

  // SCRUB CHECK
  da_ecc_pair_enc #(
      .DATA_W(LSC_GAIN_W)
  ) u_enc_even (
      .data_a(scrub_even_gain_t3[0]),
      .data_b(scrub_even_gain_t3[1]),
      .word  (scrub_encode_word_t3[0])
  );

  da_ecc_pair_enc #(
      .DATA_W(LSC_GAIN_W)
  ) u_enc_odd (
      .data_a(scrub_odd_gain_t3[0]),
      .data_b(scrub_odd_gain_t3[1]),
      .word  (scrub_encode_word_t3[1])
  );

  // A corrected codeword is written back re-encoded, the other one as read.
  always_comb begin
    ecc_status_t [1:0][1:0] status;
    status = {scrub_odd_status_t3, scrub_even_status_t3};
    for (int unsigned ram = 0; ram < 2; ram++) begin
      logic read;
      read = ram == 0 || scrub_tag_t3.odd_read;
      scrub_corrected_t3[ram] = read && (status[ram][0].corrected || status[ram][1].corrected);
      scrub_bad_t3[ram] = read && (status[ram][0].uncorrectable || status[ram][1].uncorrectable);
      scrub_job_t3.word[ram] =
          ((status[ram][0].corrected ? scrub_encode_word_t3[ram] : scrub_raw_t3[ram]) & MASK_A) |
          ((status[ram][1].corrected ? scrub_encode_word_t3[ram] : scrub_raw_t3[ram]) & MASK_B);
      scrub_job_t3.entry[ram] = scrub_tag_t3.entry[ram] +
          (status[ram][0].uncorrectable ? '0 : lsc_entry_t'(LSC_CHANNEL_ENTRIES));
    end
    scrub_job_t3.addr = scrub_tag_t3.addr;
    scrub_job_t3.bank = scrub_tag_t3.bank;
    scrub_due_t3 = scrub_corrected_t3 & scrub_live_t3 & ~cancel_t3;
    scrub_push = scrub_valid_t3 && (scrub_due_t3 != '0 || scrub_bad_t3 != '0);
  end

  // RETIRE QUEUE
  // A word pair leaves at the head once written back and once each uncorrectable word has had
  // its fault pulse. A read is issued only while the queue has room for every word in flight.
  assign head = queue[queue_head];
  assign head_valid = queue_count != '0;
  assign fetch_even_bad = read_fetch_t2 && read_even_t2 &&
      (even_status_t2[0].uncorrectable || even_status_t2[1].uncorrectable);
  assign fetch_odd_bad = read_fetch_t2 && read_odd_t2 &&
      (odd_status_t2[0].uncorrectable || odd_status_t2[1].uncorrectable);
  assign head_report[0] = head_valid && queue_fault[queue_head][0] &&
      !(fetch_even_bad || fetch_odd_bad);
  assign head_report[1] = head_valid && queue_fault[queue_head][1] &&
      !queue_fault[queue_head][0] && !(fetch_even_bad || fetch_odd_bad);
  assign head_done = head_valid &&
      (scrub_write || (queue_write[queue_head] & ~cancel_queue[queue_head]) == '0) &&
      (queue_fault[queue_head] & ~head_report) == '0;

  always_comb begin
    scrub_cancelled = scrub_valid_t3 && (scrub_corrected_t3 & ~scrub_due_t3) != '0;
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      if ((queue_write[index] & cancel_queue[index]) != '0) scrub_cancelled = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      queue_write <= '0;
      queue_fault <= '0;
    end else begin
      for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
        if (scrub_push && queue_tail == queue_index_t'(index)) begin
          queue_write[index] <= scrub_due_t3;
          queue_fault[index] <= scrub_bad_t3;
        end else if (queue_head == queue_index_t'(index)) begin
          queue_write[index] <= scrub_write ? '0 : queue_write[index] & ~cancel_queue[index];
          queue_fault[index] <= queue_fault[index] & ~head_report;
        end else begin
          queue_write[index] <= queue_write[index] & ~cancel_queue[index];
        end
      end
      if (scrub_push) queue_tail <= queue_tail + 1'b1;
      if (head_done) queue_head <= queue_head + 1'b1;
      queue_count <= queue_count + queue_count_t'(scrub_push) - queue_count_t'(head_done);
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_push) queue[queue_tail] <= scrub_job_t3;
  end

  // FAULTS AND REPAIRS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_fe_fault <= '0;
      lsc_regs_table_corrected <= '0;
    end else begin
      table_bank_t fault_bank;
      lsc_entry_t  fault_entry;
      if (fetch_even_bad) begin
        fault_entry = read_even_entry_t2 +
            (even_status_t2[0].uncorrectable ? '0 : lsc_entry_t'(LSC_CHANNEL_ENTRIES));
      end else if (fetch_odd_bad) begin
        fault_entry = read_odd_entry_t2 +
            (odd_status_t2[0].uncorrectable ? '0 : lsc_entry_t'(LSC_CHANNEL_ENTRIES));
      end else begin
        fault_entry = head_report[0] ? head.entry[0] : head.entry[1];
      end
      if (fetch_even_bad || fetch_odd_bad) fault_bank = read_bank_t2;
      else fault_bank = head_report[0] ? head.bank[0] : head.bank[1];

      table_fe_fault.valid <= fetch_even_bad || fetch_odd_bad || head_report != '0;
      table_fe_fault.cause <= ctrl_lsc_bank_in_use[fault_bank] ?
          CAUSE_TABLE_FATAL : CAUSE_TABLE_UNUSED_BANK;
      table_fe_fault.camera <= fault_bank[1];
      table_fe_fault.exposure <= '0;
      table_fe_fault.line <= row_t'(fault_entry);

      lsc_regs_table_corrected <= scrub_write ?
          event_count_t'(queue_write[queue_head][0]) + event_count_t'(queue_write[queue_head][1]) :
          '0;
    end
  end

endmodule
