// Lens-shading grid RAMs with init, register access and scrubbing.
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
    TBL_REGS_DONE,
    TBL_SCRUB_READ,
    TBL_SCRUB_WAIT,
    TBL_SCRUB_CHECK,
    TBL_SCRUB_WRITE
  } table_state_e;

  localparam int unsigned ENTRIES = LSC_ENTRIES;
  localparam int unsigned ROW_RECIPROCAL = 241;  // floor(n * 241 / 4096) = n / 17 for n < 289
  localparam int unsigned ROW_RECIPROCAL_SHIFT = 12;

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

  table_state_e        state;

  // RAM PORTS
  logic                even_en;
  logic                even_we;
  lsc_addr_t           even_addr;
  logic                odd_en;
  logic                odd_we;
  lsc_addr_t           odd_addr;
  table_word_t         write_word;
  table_word_t         even_rdata;
  table_word_t         odd_rdata;

  logic                engine_en;
  logic                engine_we;
  logic                engine_odd;
  lsc_addr_t           engine_addr;
  table_word_t         engine_wdata;
  logic                engine_free;

  // READ PIPELINE
  logic                read_fetch_t1;
  logic                read_even_t1;
  logic                read_odd_t1;
  lsc_entry_t          read_even_entry_t1;
  lsc_entry_t          read_odd_entry_t1;
  table_bank_t         read_bank_t1;
  logic                read_fetch_t2;
  logic                read_even_t2;
  logic                read_odd_t2;
  lsc_entry_t          read_even_entry_t2;
  lsc_entry_t          read_odd_entry_t2;
  table_bank_t         read_bank_t2;
  table_word_t         raw_even_t2;
  table_word_t         raw_odd_t2;
  lsc_gain_t    [ 1:0] even_gain_t2;
  lsc_gain_t    [ 1:0] odd_gain_t2;
  ecc_status_t  [ 1:0] even_status_t2;
  ecc_status_t  [ 1:0] odd_status_t2;

  // ENGINE STATE
  lsc_addr_t           init_addr;
  logic         [ 1:0] regs_channel;
  logic         [ 8:0] regs_node;
  logic                regs_outside;
  logic         [ 4:0] regs_row;
  logic         [ 4:0] regs_column;
  logic                regs_odd;
  lsc_addr_t           regs_addr;
  logic         [31:0] regs_rdata;
  table_word_t         held_word;
  logic                held_odd;
  lsc_addr_t           held_addr;

  logic                scrub_odd;
  lsc_addr_t           scrub_addr;
  lsc_node_t           scrub_node;
  logic         [ 3:0] scrub_half_row;
  logic         [ 2:0] scrub_bank_pair;  // {physical bank, pair}
  logic                scrub_last;

  table_word_t         check_raw;
  lsc_gain_t    [ 1:0] check_gain;
  ecc_status_t  [ 1:0] check_status;
  lsc_gain_t    [ 1:0] encode_data;
  table_word_t         encode_word;
  logic                use_encoded_a;
  logic                use_encoded_b;

  // ARBITRATION
  assign engine_free = !fetch_table_read;

  always_comb begin
    even_en = 1'b0;
    even_we = 1'b0;
    even_addr = engine_addr;
    odd_en = 1'b0;
    odd_we = 1'b0;
    odd_addr = engine_addr;
    write_word = engine_wdata;
    if (fetch_table_read) begin
      even_en = 1'b1;
      even_addr = fetch_table_even_addr;
      odd_en = fetch_table_odd_read;
      odd_addr = fetch_table_odd_addr;
    end else if (state == TBL_INIT) begin
      even_en = 1'b1;
      even_we = 1'b1;
      even_addr = init_addr;
      odd_en = init_addr < lsc_addr_t'(LSC_ODD_WORDS);
      odd_we = 1'b1;
      odd_addr = init_addr;
      write_word = encode_word;
    end else if (engine_en) begin
      even_en = !engine_odd;
      even_we = engine_we;
      odd_en  = engine_odd;
      odd_we  = engine_we;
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
      .wdata(write_word),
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
      .wdata(write_word),
      .rdata(odd_rdata)
  );

  // READ RETURN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fetch_t1 <= 1'b0;
      read_fetch_t2 <= 1'b0;
      table_fetch_valid <= 1'b0;
    end else begin
      read_fetch_t1 <= fetch_table_read && !ctrl_all_abort;
      read_fetch_t2 <= read_fetch_t1 && !ctrl_all_abort;
      table_fetch_valid <= read_fetch_t2 && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    read_even_t1 <= even_en && !even_we;
    read_odd_t1  <= odd_en && !odd_we;
    if (fetch_table_read) begin
      read_even_entry_t1 <= fetch_table_even_entry;
      read_odd_entry_t1 <= fetch_table_odd_entry;
      read_bank_t1 <= fetch_table_bank;
    end
    read_even_t2 <= read_even_t1;
    read_odd_t2 <= read_odd_t1;
    read_even_entry_t2 <= read_even_entry_t1;
    read_odd_entry_t2 <= read_odd_entry_t1;
    read_bank_t2 <= read_bank_t1;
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

  // The engine reads one RAM at a time, so its return is picked by held_odd.
  assign check_raw = held_odd ? raw_odd_t2 : raw_even_t2;
  assign check_gain = held_odd ? odd_gain_t2 : even_gain_t2;
  assign check_status = held_odd ? odd_status_t2 : even_status_t2;

  // WRITE WORDS
  always_comb begin
    encode_data[0] = LSC_GAIN_DEFAULT;
    encode_data[1] = LSC_GAIN_DEFAULT;
    use_encoded_a  = 1'b1;
    use_encoded_b  = 1'b1;
    if (state == TBL_REGS_CHECK) begin
      encode_data[0] = regs_lsc_req.wdata[LSC_GAIN_W-1:0];
      encode_data[1] = regs_lsc_req.wdata[LSC_GAIN_W-1:0];
      use_encoded_a  = !regs_channel[0];
      use_encoded_b  = regs_channel[0];
    end else if (state == TBL_SCRUB_CHECK) begin
      encode_data   = check_gain;
      use_encoded_a = check_status[0].corrected;
      use_encoded_b = check_status[1].corrected;
    end
  end

  da_ecc_pair_enc #(
      .DATA_W(LSC_GAIN_W)
  ) u_enc (
      .data_a(encode_data[0]),
      .data_b(encode_data[1]),
      .word  (encode_word)
  );

  // ENGINE PORT
  assign engine_en = state inside {TBL_REGS_READ, TBL_SCRUB_READ, TBL_REGS_WRITE, TBL_SCRUB_WRITE};
  assign engine_we = state inside {TBL_REGS_WRITE, TBL_SCRUB_WRITE};
  assign engine_odd = held_odd;
  assign engine_addr = held_addr;
  assign engine_wdata = held_word;

  // SCRUB SWEEP ORDER
  assign scrub_last = scrub_odd && scrub_addr == lsc_addr_t'(LSC_ODD_WORDS - 1);

  // SEQUENCER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TBL_INIT;
      init_addr <= '0;
      lsc_regs_init_done <= 1'b0;
      scrub_odd <= 1'b0;
      scrub_addr <= '0;
      scrub_node <= '0;
      scrub_half_row <= '0;
      scrub_bank_pair <= '0;
      held_odd <= 1'b0;
      held_addr <= '0;
    end else begin
      case (state)
        TBL_INIT: begin
          if (engine_free) begin
            init_addr <= init_addr + 1'b1;
            if (init_addr == lsc_addr_t'(LSC_EVEN_WORDS - 1)) begin
              lsc_regs_init_done <= 1'b1;
              state <= TBL_IDLE;
            end
          end
        end

        TBL_IDLE: begin
          if (regs_lsc_req.valid) begin
            state <= TBL_REGS_SPLIT;
          end else begin
            held_odd <= scrub_odd;
            held_addr <= scrub_addr;
            state <= TBL_SCRUB_READ;
          end
        end

        TBL_REGS_SPLIT: state <= TBL_REGS_ROW;
        TBL_REGS_ROW:   state <= TBL_REGS_ADDR;

        TBL_REGS_ADDR: begin
          held_odd <= regs_odd;
          held_addr <= regs_addr;
          state <= regs_outside ? TBL_REGS_DONE : TBL_REGS_READ;
        end

        TBL_REGS_READ:  if (engine_free) state <= TBL_REGS_WAIT;
        TBL_REGS_WAIT:  state <= TBL_REGS_CHECK;
        TBL_REGS_CHECK: state <= regs_lsc_req.write ? TBL_REGS_WRITE : TBL_REGS_DONE;
        TBL_REGS_WRITE: if (engine_free) state <= TBL_REGS_DONE;
        TBL_REGS_DONE:  state <= TBL_IDLE;

        TBL_SCRUB_READ: if (engine_free) state <= TBL_SCRUB_WAIT;
        TBL_SCRUB_WAIT: state <= TBL_SCRUB_CHECK;

        TBL_SCRUB_CHECK, TBL_SCRUB_WRITE: begin
          if (state == TBL_SCRUB_CHECK && (check_status[0].corrected || check_status[1].corrected)) begin
            state <= TBL_SCRUB_WRITE;
          end else if (state == TBL_SCRUB_CHECK || engine_free) begin
            state <= TBL_IDLE;
            scrub_addr <= scrub_addr + 1'b1;
            scrub_node <= scrub_node + 1'b1;
            if (scrub_node == lsc_node_t'(LSC_LAST_NODE)) begin
              scrub_node <= '0;
              scrub_half_row <= scrub_half_row + 1'b1;
              if (scrub_half_row == 4'((scrub_odd ? LSC_ODD_ROWS : LSC_EVEN_ROWS) - 1)) begin
                scrub_half_row  <= '0;
                scrub_bank_pair <= scrub_bank_pair + 1'b1;
              end
            end
            if (!scrub_odd && scrub_addr == lsc_addr_t'(LSC_EVEN_WORDS - 1)) begin
              scrub_odd  <= 1'b1;
              scrub_addr <= '0;
            end
            if (scrub_last) begin
              scrub_odd <= 1'b0;
              scrub_addr <= '0;
              scrub_node <= '0;
              scrub_half_row <= '0;
              scrub_bank_pair <= '0;
            end
          end
        end

        default: state <= TBL_IDLE;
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

  // HELD WORDS
  always_ff @(posedge clk) begin
    if (state == TBL_REGS_CHECK || state == TBL_SCRUB_CHECK) begin
      held_word <= ((use_encoded_a ? encode_word : check_raw) & MASK_A) |
          ((use_encoded_b ? encode_word : check_raw) & MASK_B);
    end
  end

  assign lsc_regs_rsp.ready = state == TBL_REGS_DONE;
  assign lsc_regs_rsp.rdata = regs_outside ? '0 : regs_rdata;

  // FAULTS AND REPAIRS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_fe_fault <= '0;
      lsc_regs_table_corrected <= '0;
    end else begin
      logic fetch_even_bad;
      logic fetch_odd_bad;
      logic scrub_bad;
      table_bank_t fault_bank;
      lsc_entry_t fault_entry;
      fetch_even_bad = read_fetch_t2 && read_even_t2 &&
          (even_status_t2[0].uncorrectable || even_status_t2[1].uncorrectable);
      fetch_odd_bad = read_fetch_t2 && read_odd_t2 &&
          (odd_status_t2[0].uncorrectable || odd_status_t2[1].uncorrectable);
      scrub_bad = state == TBL_SCRUB_CHECK &&
          (check_status[0].uncorrectable || check_status[1].uncorrectable);

      if (fetch_even_bad) begin
        fault_entry = read_even_entry_t2 +
            (even_status_t2[0].uncorrectable ? '0 : lsc_entry_t'(LSC_CHANNEL_ENTRIES));
      end else if (fetch_odd_bad) begin
        fault_entry = read_odd_entry_t2 +
            (odd_status_t2[0].uncorrectable ? '0 : lsc_entry_t'(LSC_CHANNEL_ENTRIES));
      end else begin
        fault_entry = entry_of(scrub_bank_pair[0], scrub_half_row, scrub_odd, scrub_node) +
            (check_status[0].uncorrectable ? '0 : lsc_entry_t'(LSC_CHANNEL_ENTRIES));
      end
      fault_bank = (fetch_even_bad || fetch_odd_bad) ? read_bank_t2 : scrub_bank_pair[2:1];

      table_fe_fault.valid <= fetch_even_bad || fetch_odd_bad || scrub_bad;
      table_fe_fault.cause <= ctrl_lsc_bank_in_use[fault_bank] ?
          CAUSE_TABLE_FATAL : CAUSE_TABLE_UNUSED_BANK;
      table_fe_fault.camera <= fault_bank[1];
      table_fe_fault.exposure <= '0;
      table_fe_fault.line <= row_t'(fault_entry);

      lsc_regs_table_corrected <= event_count_t'(state == TBL_SCRUB_WRITE && engine_free);
    end
  end

endmodule
