// Live zone RAM, the result banks of both cameras, the end-of-frame copy and the window reads.
module da_stats_store
  import da_pkg::*;
  import da_stats_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    input grid_t frame_zones_x,  // NX
    input grid_t frame_zones_y,  // NY

    // ZONE ROW WRITES
    input  logic       gain_write_valid_g8,
    input  zone_t      gain_write_zone_g8,
    input  logic       gain_write_last_g8,
    input  gain_t      gain_write_gain_g8,
    output zone_axis_t write_row_zone_x,
    input  zone_sums_t row_write_sums,
    output logic       store_ctrl_row_stored, // last record of the zone row written

    // END-OF-FRAME COPY
    input  logic                           ctrl_store_copy_start,
    input  table_bank_t                    ctrl_store_copy_bank,
    output logic                           copy_hist_read_c0,
    output bin_t                           copy_hist_index_c0,
    input  logic        [HIST_COUNT_W-1:0] hist_copy_count_c1,
    output logic                           store_ctrl_copy_done,

    // WINDOW READS
    input logic [CAMERAS-1:0] ctrl_store_visible_bank_prev,  // visible in the previous cycle
    input logic [CAMERAS-1:0] ctrl_store_results_valid_prev,
    input table_req_t regs_stats_req,
    output result_rsp_t stats_regs_rsp,
    output event_count_t store_regs_corrected,

    // CHECKER VIEW
    output logic [TABLE_BANKS-1:0] store_check_copy_write,  // copy writes bank b
    output logic [TABLE_BANKS-1:0] store_check_read         // window read of bank b
);

  localparam int unsigned COPY_STAGES = 4;
  localparam int unsigned BACKLOG_W = 12;
  localparam int unsigned COPY_FIX_W = $clog2(2 * ZONE_VALUES + 1);
  localparam int unsigned BANKS = TABLE_BANKS;

  typedef logic [STATS_SUM_W-1:0] value_t;

  // ZONE RECORD WRITE
  logic                           write_valid_w1;
  zone_t                          write_zone_w1;
  logic                           write_last_w1;
  value_t       [ZONE_VALUES-1:0] write_values_w1;
  logic                           write_valid_w2;
  zone_t                          write_zone_w2;
  logic                           write_last_w2;
  record_word_t                   write_record_w2;
  record_word_t                   write_record_d;

  assign write_row_zone_x = gain_write_zone_g8[ZONE_AXIS_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_w1 <= 1'b0;
      write_valid_w2 <= 1'b0;
      store_ctrl_row_stored <= 1'b0;
    end else begin
      write_valid_w1 <= gain_write_valid_g8 && !ctrl_all_abort;
      write_valid_w2 <= write_valid_w1 && !ctrl_all_abort;
      store_ctrl_row_stored <= write_valid_w2 && write_last_w2 && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_write_valid_g8) begin
      write_zone_w1 <= gain_write_zone_g8;
      write_last_w1 <= gain_write_last_g8;
      write_values_w1[ZV_RSUM] <= row_write_sums.rsum;
      write_values_w1[ZV_GSUM] <= row_write_sums.gsum;
      write_values_w1[ZV_BSUM] <= row_write_sums.bsum;
      write_values_w1[ZV_AWB_COUNT] <= value_t'(row_write_sums.awb_count);
      write_values_w1[ZV_YSUM] <= row_write_sums.ysum;
      write_values_w1[ZV_PIXELS] <= value_t'(row_write_sums.pixels);
      write_values_w1[ZV_GAIN] <= value_t'(gain_write_gain_g8);
    end
    if (write_valid_w1) begin
      write_zone_w2   <= write_zone_w1;
      write_last_w2   <= write_last_w1;
      write_record_w2 <= write_record_d;
    end
  end

  for (genvar value = 0; value < ZONE_VALUES; value++) begin : gen_write_enc
    da_ecc_pair_enc #(
        .DATA_W(VALUE_HALF_W)
    ) u_enc (
        .data_a(write_values_w1[value][VALUE_HALF_W-1:0]),
        .data_b(write_values_w1[value][VALUE_W-1:VALUE_HALF_W]),
        .word  (write_record_d[value])
    );
  end

  // COPY ISSUE
  logic                        copy_active;
  zone_t                       copy_index;
  table_bank_t                 copy_bank;
  logic        [COPY_STAGES:1] copy_valid_q;
  zone_t       [COPY_STAGES:1] copy_zone_q;
  logic        [COPY_STAGES:1] copy_in_grid_q;
  logic                        copy_in_grid_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active <= 1'b0;
      copy_index <= '0;
      copy_bank <= '0;
      copy_valid_q <= '0;
      store_ctrl_copy_done <= 1'b0;
    end else if (ctrl_all_abort) begin
      copy_active <= 1'b0;
      copy_index <= '0;
      copy_valid_q <= '0;
      store_ctrl_copy_done <= 1'b0;
    end else begin
      if (ctrl_store_copy_start) begin
        copy_active <= 1'b1;
        copy_index  <= '0;
        copy_bank   <= ctrl_store_copy_bank;
      end else if (copy_active) begin
        copy_index <= copy_index + 1'b1;
        if (copy_index == zone_t'(ZONES - 1)) copy_active <= 1'b0;
      end
      copy_valid_q <= {copy_valid_q[COPY_STAGES-1:1], copy_active};
      store_ctrl_copy_done <= copy_valid_q[COPY_STAGES] &&
          copy_zone_q[COPY_STAGES] == zone_t'(ZONES - 1);
    end
  end

  assign copy_hist_read_c0 = copy_active;
  assign copy_hist_index_c0 = copy_index;
  assign copy_in_grid_d = (grid_t'(copy_index[ZONE_AXIS_W-1:0]) < frame_zones_x) &&
      (grid_t'(copy_index[ZONE_IDX_W-1:ZONE_AXIS_W]) < frame_zones_y);

  always_ff @(posedge clk) begin
    copy_zone_q[1] <= copy_index;
    copy_in_grid_q[1] <= copy_in_grid_d;
    for (int unsigned stage = 2; stage <= COPY_STAGES; stage++) begin
      copy_zone_q[stage] <= copy_zone_q[stage-1];
      copy_in_grid_q[stage] <= copy_in_grid_q[stage-1];
    end
  end

  // LIVE ZONE RAM
  logic         live_en;
  logic         live_we;
  zone_t        live_addr;
  record_word_t live_rdata;

  assign live_en   = write_valid_w2 || copy_active;
  assign live_we   = write_valid_w2;
  assign live_addr = write_valid_w2 ? write_zone_w2 : copy_index;

  da_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(ZONES)
  ) u_live_ram (
      .clk  (clk),
      .en   (live_en),
      .we   (live_we),
      .addr (live_addr),
      .wdata(write_record_w2),
      .rdata(live_rdata)
  );

  // COPY DECODE AND ENCODE
  record_word_t                         record_c2;
  logic         [HIST_COUNT_W-1:0]      hist_c2;
  value_t       [ ZONE_VALUES-1:0]      decoded_d;
  ecc_status_t  [ ZONE_VALUES-1:0][1:0] decoded_status_d;
  value_t       [ ZONE_VALUES-1:0]      values_c3;
  logic         [ ZONE_VALUES-1:0]      keep_c3;  // copied as read
  record_word_t                         record_c3;
  logic         [  COPY_FIX_W-1:0]      fixed_c3;
  logic         [HIST_COUNT_W-1:0]      hist_c3;
  record_word_t                         record_c4;
  value_word_t                          hist_word_c4;
  logic         [  COPY_FIX_W-1:0]      fixed_d;
  record_word_t                         copy_record_d;
  value_word_t                          hist_word_d;
  value_t                               hist_value_c3;

  always_ff @(posedge clk) begin
    if (copy_valid_q[1]) begin
      record_c2 <= live_rdata;
      hist_c2   <= hist_copy_count_c1;
    end
  end

  for (genvar value = 0; value < ZONE_VALUES; value++) begin : gen_copy_dec
    da_ecc_pair_dec #(
        .DATA_W(VALUE_HALF_W)
    ) u_dec (
        .word    (record_c2[value]),
        .data_a  (decoded_d[value][VALUE_HALF_W-1:0]),
        .data_b  (decoded_d[value][VALUE_W-1:VALUE_HALF_W]),
        .status_a(decoded_status_d[value][0]),
        .status_b(decoded_status_d[value][1])
    );
  end

  always_comb begin
    fixed_d = '0;
    for (int unsigned value = 0; value < ZONE_VALUES; value++) begin
      fixed_d = fixed_d + COPY_FIX_W'(decoded_status_d[value][0].corrected) +
          COPY_FIX_W'(decoded_status_d[value][1].corrected);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_c3 <= '0;
    end else begin
      fixed_c3 <= (copy_valid_q[2] && copy_in_grid_q[2] && !ctrl_all_abort) ? fixed_d : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid_q[2]) begin
      values_c3 <= decoded_d;
      record_c3 <= record_c2;
      hist_c3   <= hist_c2;
      for (int unsigned value = 0; value < ZONE_VALUES; value++) begin
        keep_c3[value] <= decoded_status_d[value][0].uncorrectable ||
            decoded_status_d[value][1].uncorrectable;
      end
    end
  end

  assign hist_value_c3 = value_t'(hist_c3);

  da_ecc_pair_enc #(
      .DATA_W(VALUE_HALF_W)
  ) u_hist_enc (
      .data_a(hist_value_c3[VALUE_HALF_W-1:0]),
      .data_b(hist_value_c3[VALUE_W-1:VALUE_HALF_W]),
      .word  (hist_word_d)
  );

  for (genvar value = 0; value < ZONE_VALUES; value++) begin : gen_copy_enc
    da_ecc_pair_enc #(
        .DATA_W(VALUE_HALF_W)
    ) u_enc (
        .data_a(values_c3[value][VALUE_HALF_W-1:0]),
        .data_b(values_c3[value][VALUE_W-1:VALUE_HALF_W]),
        .word  (copy_record_d[value])
    );
  end

  always_ff @(posedge clk) begin
    if (copy_valid_q[3]) begin
      hist_word_c4 <= hist_word_d;
      for (int unsigned value = 0; value < ZONE_VALUES; value++) begin
        if (!copy_in_grid_q[3]) begin
          record_c4[value] <= '0;
        end else if (keep_c3[value]) begin
          record_c4[value] <= record_c3[value];
        end else begin
          record_c4[value] <= copy_record_d[value];
        end
      end
    end
  end

  // WINDOW READ REQUEST
  logic                             read_busy;
  logic                             read_start;
  logic                             read_ram;  // request needs a RAM read
  logic                             read_zone_d;
  logic        [RESULT_INDEX_W-1:0] read_index_d;
  zone_t                            read_entry_d;
  logic                             read_camera_d;
  table_bank_t                      read_bank_d;
  table_bank_t                      read_bank_r1;
  logic                             read_ram_r1;
  logic                             read_zone_r1;
  logic        [ WORD_SELECT_W-1:0] read_word_r1;
  logic                             read_pending_r1;
  logic                             read_pending_r2;
  logic                             read_ram_r2;
  value_word_t                      read_word_r2;
  value_t                           read_value_d;
  ecc_status_t [               1:0] read_status_d;

  // The windows are read-only and have one bank as seen by software
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [              31:0] write_data_unused;
  logic                             request_bank_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_data_unused = regs_stats_req.wdata;
  assign request_bank_unused = regs_stats_req.bank;
  assign read_camera_d = regs_stats_req.camera;
  assign read_bank_d = {read_camera_d, ctrl_store_visible_bank_prev[read_camera_d]};
  assign read_index_d = RESULT_INDEX_W'(regs_stats_req.index);
  assign read_zone_d = read_index_d >= RESULT_INDEX_W'(HIST_BINS);
  assign read_entry_d = read_zone_d ? zone_t'((read_index_d - RESULT_INDEX_W'(HIST_BINS)) >>
                                              WORD_SELECT_W)
                                    : zone_t'(read_index_d);
  assign read_start = regs_stats_req.valid && !read_busy;
  assign read_ram = read_start && !regs_stats_req.write &&
      ctrl_store_results_valid_prev[read_camera_d] &&
      32'(read_index_d) < RESULT_ENTRIES &&
      !(read_zone_d && regs_stats_req.index[WORD_SELECT_W-1:0] == WORD_SELECT_W'(ZONE_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      read_pending_r1 <= 1'b0;
      read_pending_r2 <= 1'b0;
      read_ram_r1 <= 1'b0;
      read_ram_r2 <= 1'b0;
      stats_regs_rsp <= '0;
    end else begin
      if (read_start) begin
        read_busy <= 1'b1;
      end else if (stats_regs_rsp.ready) begin
        read_busy <= 1'b0;
      end
      read_pending_r1 <= read_start;
      read_pending_r2 <= read_pending_r1;
      read_ram_r1 <= read_ram;
      read_ram_r2 <= read_ram_r1;
      stats_regs_rsp.ready <= read_pending_r2;
      stats_regs_rsp.error <= read_pending_r2 && read_ram_r2 &&
          (read_status_d[0].uncorrectable || read_status_d[1].uncorrectable);
      stats_regs_rsp.rdata <= (read_pending_r2 && read_ram_r2) ? read_value_d : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_bank_r1 <= read_bank_d;
      read_zone_r1 <= read_zone_d;
      read_word_r1 <= regs_stats_req.index[WORD_SELECT_W-1:0];
    end
  end

  // RESULT BANKS
  value_word_t  [BANKS-1:0] hist_rdata;
  record_word_t [BANKS-1:0] zone_rdata;
  logic                     copy_write_c4;

  assign copy_write_c4 = copy_valid_q[COPY_STAGES];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic copy_here;
    logic read_hist;
    logic read_zone;

    assign copy_here = copy_write_c4 && copy_bank == table_bank_t'(bank);
    assign read_hist = read_ram && !read_zone_d && read_bank_d == table_bank_t'(bank);
    assign read_zone = read_ram && read_zone_d && read_bank_d == table_bank_t'(bank);
    assign store_check_copy_write[bank] = copy_here;
    assign store_check_read[bank] = read_hist || read_zone;

    da_ram_sp #(
        .WIDTH(VALUE_WORD_W),
        .DEPTH(HIST_BINS)
    ) u_hist_ram (
        .clk  (clk),
        .en   (copy_here || read_hist),
        .we   (copy_here),
        .addr (copy_here ? copy_zone_q[COPY_STAGES] : read_entry_d),
        .wdata(hist_word_c4),
        .rdata(hist_rdata[bank])
    );

    da_ram_sp #(
        .WIDTH(RECORD_W),
        .DEPTH(ZONES)
    ) u_zone_ram (
        .clk  (clk),
        .en   (copy_here || read_zone),
        .we   (copy_here),
        .addr (copy_here ? copy_zone_q[COPY_STAGES] : read_entry_d),
        .wdata(record_c4),
        .rdata(zone_rdata[bank])
    );
  end

  // WINDOW READ RETURN
  // Word 7 is padded with zero so that every select value names a word.
  value_word_t [ZONE_WORDS-1:0] zone_words_r1;

  assign zone_words_r1 = {value_word_t'(0), zone_rdata[read_bank_r1]};

  always_ff @(posedge clk) begin
    if (read_ram_r1) begin
      read_word_r2 <= read_zone_r1 ? zone_words_r1[read_word_r1] : hist_rdata[read_bank_r1];
    end
  end

  da_ecc_pair_dec #(
      .DATA_W(VALUE_HALF_W)
  ) u_read_dec (
      .word    (read_word_r2),
      .data_a  (read_value_d[VALUE_HALF_W-1:0]),
      .data_b  (read_value_d[VALUE_W-1:VALUE_HALF_W]),
      .status_a(read_status_d[0]),
      .status_b(read_status_d[1])
  );

  // CORRECTION REPORT
  // The copy can repair up to 14 codewords in one cycle, more than one report carries, so the
  // count is kept and handed on at most seven per cycle.
  logic         [BACKLOG_W-1:0] backlog_q;
  logic         [BACKLOG_W-1:0] backlog_d;
  event_count_t                 report_d;

  always_comb begin
    backlog_d = backlog_q + BACKLOG_W'(fixed_c3);
    if (read_pending_r2 && read_ram_r2) begin
      backlog_d = backlog_d + BACKLOG_W'(read_status_d[0].corrected) +
          BACKLOG_W'(read_status_d[1].corrected);
    end
    report_d = (backlog_d > BACKLOG_W'(7)) ? event_count_t'(7) : event_count_t'(backlog_d);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= '0;
      store_regs_corrected <= '0;
    end else begin
      backlog_q <= backlog_d - BACKLOG_W'(report_d);
      store_regs_corrected <= report_d;
    end
  end

endmodule
