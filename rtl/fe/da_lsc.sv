// Lens-shading gain per pixel from a bilinear node grid.
module da_lsc
  import da_pkg::*;
  import da_fe_pkg::*;
#(
    parameter int unsigned COPIES = 1  // readers of each lane's gain
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    input frame_cfg_t [1:0] regs_all_frame,
    input fe_cfg_t    [1:0] regs_fe_cfg,

    // TABLE ACCESS AND EVENTS
    input  table_req_t                     regs_lsc_req,
    output table_rsp_t                     lsc_regs_rsp,
    output logic                           lsc_regs_init_done,
    input  logic         [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use,
    output event_count_t                   lsc_regs_table_corrected,
    output fault_t                         lsc_fe_fault,

    // FRAME AND ROW CONTROL FROM THE WINDOW
    input  logic        fe_lsc_frame_start,
    input  logic        fe_lsc_frame_ctx,
    input  table_bank_t fe_lsc_frame_bank,
    input  logic        fe_lsc_row_start,    // takes one fetched row
    output logic        lsc_fe_row_ready,

    // PIXEL POSITIONS IN, GAINS OUT
    input  logic                                  fe_lsc_valid_s2,
    input  beat_idx_t                             fe_lsc_beat_s2,
    input  logic          [      1:0]             fe_lsc_row_s2,    // output row mod 4
    input  logic                                  fe_lsc_ctx_s2,
    input  logic                                  fe_lsc_eol_s2,
    input  logic          [LANES-1:0]             fe_lsc_blue_s2,   // B site of a 4x4 frame
    output shading_gain_t [LANES-1:0][COPIES-1:0] lsc_fe_gain_s7
);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_SETUP,
    FETCH_READ,
    FETCH_DRAIN
  } fetch_state_e;

  localparam int unsigned PRODUCT_W = LSC_GAIN_W + LSC_WEIGHT_W;
  localparam int unsigned HALF_W = LSC_ROW_GAIN_W / 2;
  localparam int unsigned PART_W = HALF_W + LSC_WEIGHT_W;
  localparam int unsigned SUM_W = PART_W + 1;
  localparam int unsigned INTERP_W = LSC_ROW_GAIN_W + LSC_WEIGHT_W + 1;
  localparam int unsigned INTERPOLATORS = 3;
  localparam lsc_node_t LAST_NODE = lsc_node_t'(LSC_LAST_NODE);

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [INTERP_W-1:0] interp_t;

  // Node index and weights of a position along one axis of the grid.
  typedef struct packed {
    lsc_node_t   first;
    lsc_node_t   second;
    lsc_weight_t first_weight;
    lsc_weight_t second_weight;
  } span_t;

  // Row gain array that an interpolator writes.
  typedef struct packed {
    logic enable;
    logic row;  // row of the pair
    logic blue;  // the B array of a 4x4 RB row
    logic lane;
  } gain_target_t;

  // Work of one interpolator in a pass of the fetch.
  typedef struct packed {
    gain_target_t target;
    logic         codeword;       // 0 A, 1 B
    lsc_weight_t  first_weight;
    lsc_weight_t  second_weight;
  } interp_job_t;

  function automatic span_t span_of(input logic [COL_W-1:0] position, input logic [3:0] cell_log2);
    span_t span;
    logic [COL_W-1:0] node_index;
    lsc_weight_t offset;
    node_index = position >> cell_log2;
    offset = lsc_weight_t'(position - (node_index << cell_log2));
    span.first = (node_index >= COL_W'(LSC_LAST_NODE)) ? LAST_NODE : lsc_node_t'(node_index);
    span.second = (node_index >= COL_W'(LSC_LAST_NODE)) ? LAST_NODE : lsc_node_t'(node_index + 1'b1);
    span.second_weight = offset;
    span.first_weight = (lsc_weight_t'(1) << cell_log2) - offset;
    return span;
  endfunction

  fetch_state_e fetch_state;
  logic frame_active;
  logic frame_ctx;
  logic frame_rgbir4;
  logic frame_rb_row;  // parity of the 4x4 rows of R and B sites
  logic frame_rb_lane;  // lane of their R and B sites
  table_bank_t frame_bank;
  row_t fetch_row;  // even row of the pair
  logic [2:0] rows_ready;
  logic [1:0] slots_free;
  logic slot_release;
  logic fetch_start;
  logic fetch_done;

  // PAIR SETTINGS OF THE FETCH
  logic fetch_slot;
  logic fetch_cfa_lane_b;  // Bayer lane 0 reads codeword B
  logic fetch_cfa_pair;  // Bayer row 0 of the pair reads pair 1
  logic fetch_first_odd;  // node row j0 is in the odd RAM
  logic fetch_single;  // j0 = j1 = 16
  lsc_weight_t fetch_first_weight;  // row 0 of the pair
  lsc_weight_t fetch_second_weight;
  logic [3:0] fetch_shift;
  lsc_addr_t [1:0] fetch_even_base;  // [pair]
  lsc_addr_t [1:0] fetch_odd_base;
  lsc_entry_t [1:0] fetch_even_entry_base;
  lsc_entry_t [1:0] fetch_odd_entry_base;
  logic fetch_pass;
  lsc_node_t fetch_node;
  lsc_addr_t fetch_even_addr;
  lsc_addr_t fetch_odd_addr;
  lsc_entry_t fetch_even_entry;
  lsc_entry_t fetch_odd_entry;
  lsc_node_t return_node;
  logic return_pass;

  logic table_fetch_valid;
  lsc_gain_t [1:0] table_fetch_even_gain;
  lsc_gain_t [1:0] table_fetch_odd_gain;
  fault_t table_fe_fault;

  interp_job_t [INTERPOLATORS-1:0] interp_job;
  logic interp_valid_f4;
  logic interp_last_f4;
  lsc_node_t interp_node_f4;
  gain_target_t [INTERPOLATORS-1:0] interp_target_f4;
  product_t [INTERPOLATORS-1:0] interp_first_f4;
  product_t [INTERPOLATORS-1:0] interp_second_f4;

  // ROW GAINS, [pair slot][row of the pair][lane] and the B array of a 4x4 RB row
  lsc_row_gain_t [1:0][1:0][LANES-1:0][LSC_NODES-1:0] row_gain;
  lsc_row_gain_t [1:0][LSC_NODES-1:0] blue_gain;

  // PIXEL PATH
  logic pixel_valid_s3;
  logic pixel_valid_s4;
  logic pixel_valid_s5;
  logic pixel_valid_s6;
  logic pixel_ctx_s3;
  logic pixel_ctx_s4;
  logic pixel_ctx_s5;
  logic pixel_ctx_s6;
  logic [1:0] pixel_row_s3;
  logic [LANES-1:0] pixel_blue_s3;
  logic pixel_eol_s3;
  span_t [LANES-1:0] pixel_span_s3;
  lsc_row_gain_t [LANES-1:0] pixel_first_s4;
  lsc_row_gain_t [LANES-1:0] pixel_second_s4;
  lsc_weight_t [LANES-1:0] pixel_first_weight_s4;
  lsc_weight_t [LANES-1:0] pixel_second_weight_s4;
  part_t [LANES-1:0] pixel_first_high_s5;
  part_t [LANES-1:0] pixel_first_low_s5;
  part_t [LANES-1:0] pixel_second_high_s5;
  part_t [LANES-1:0] pixel_second_low_s5;
  sum_t [LANES-1:0] pixel_high_s6;
  sum_t [LANES-1:0] pixel_low_s6;

  // TABLE
  da_lsc_table u_table (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_all_abort          (ctrl_all_abort),
      .fetch_table_read        (fetch_state == FETCH_READ),
      .fetch_table_odd_read    (!fetch_single),
      .fetch_table_even_addr   (fetch_even_addr),
      .fetch_table_odd_addr    (fetch_odd_addr),
      .fetch_table_even_entry  (fetch_even_entry),
      .fetch_table_odd_entry   (fetch_odd_entry),
      .fetch_table_bank        (frame_bank),
      .table_fetch_valid       (table_fetch_valid),
      .table_fetch_even_gain   (table_fetch_even_gain),
      .table_fetch_odd_gain    (table_fetch_odd_gain),
      .regs_lsc_req            (regs_lsc_req),
      .lsc_regs_rsp            (lsc_regs_rsp),
      .lsc_regs_init_done      (lsc_regs_init_done),
      .ctrl_lsc_bank_in_use    (ctrl_lsc_bank_in_use),
      .lsc_regs_table_corrected(lsc_regs_table_corrected),
      .table_fe_fault          (table_fe_fault)
  );

  assign lsc_fe_fault = table_fe_fault;

  // PAIR FETCH SEQUENCE
  // Both rows of a pair lie in one cell, because cells are at least two rows high, so one pass
  // over each node pair serves both rows.
  assign fetch_start = fetch_state == FETCH_IDLE && frame_active && slots_free != '0 &&
      fetch_row < regs_all_frame[frame_ctx].height;
  assign fetch_done = (fetch_state == FETCH_SETUP && !regs_fe_cfg[frame_ctx].lsc_enable) ||
      (interp_valid_f4 && interp_last_f4);
  assign lsc_fe_row_ready = rows_ready != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      frame_active <= 1'b0;
      frame_ctx <= 1'b0;
      frame_rgbir4 <= 1'b0;
      frame_rb_row <= 1'b0;
      frame_rb_lane <= 1'b0;
      frame_bank <= '0;
      fetch_row <= '0;
      rows_ready <= '0;
      slots_free <= 2'd2;
      fetch_pass <= 1'b0;
      fetch_node <= '0;
    end else if (ctrl_all_abort) begin
      fetch_state <= FETCH_IDLE;
      frame_active <= 1'b0;
      fetch_row <= '0;
      rows_ready <= '0;
      slots_free <= 2'd2;
      fetch_pass <= 1'b0;
      fetch_node <= '0;
    end else begin
      if (fe_lsc_frame_start) begin
        frame_active <= 1'b1;
        frame_ctx <= fe_lsc_frame_ctx;
        frame_rgbir4 <= regs_all_frame[fe_lsc_frame_ctx].pattern == PATTERN_RGBIR_4;
        frame_rb_row <= regs_all_frame[fe_lsc_frame_ctx].phase[2];
        frame_rb_lane <= regs_all_frame[fe_lsc_frame_ctx].phase[0];
        frame_bank <= fe_lsc_frame_bank;
        fetch_row <= '0;
      end

      case (fetch_state)
        FETCH_IDLE: if (fetch_start) fetch_state <= FETCH_SETUP;
        FETCH_SETUP: begin
          fetch_pass  <= 1'b0;
          fetch_node  <= '0;
          fetch_state <= regs_fe_cfg[frame_ctx].lsc_enable ? FETCH_READ : FETCH_IDLE;
        end
        FETCH_READ: begin
          fetch_node <= (fetch_node == LAST_NODE) ? '0 : fetch_node + 1'b1;
          if (fetch_node == LAST_NODE) begin
            fetch_pass <= 1'b1;
            if (fetch_pass) fetch_state <= FETCH_DRAIN;
          end
        end
        FETCH_DRAIN: if (fetch_done) fetch_state <= FETCH_IDLE;
        default: fetch_state <= FETCH_IDLE;
      endcase

      // The context may be refilled for a later frame once this one is done,
      // so the fetch stops at the last pair rather than watching the height.
      if (fetch_done) begin
        fetch_row <= fetch_row + row_t'(2);
        if (fetch_row == regs_all_frame[frame_ctx].height - row_t'(2)) frame_active <= 1'b0;
      end
      rows_ready <= rows_ready + (fetch_done ? 3'd2 : 3'd0) - 3'(fe_lsc_row_start);
      slots_free <= slots_free + 2'(slot_release) - 2'(fetch_start);
    end
  end

  // PAIR SETUP
  // Node rows j0 and j1 of the pair, and the RAM lines of both channel pairs.
  always_ff @(posedge clk) begin
    if (fetch_start) begin
      span_t rows;
      logic [3:0] cell_log2;
      logic [4:0] even_row;
      logic [4:0] odd_row;
      cell_log2 = lsc_cell_log2(regs_fe_cfg[frame_ctx].lsc_cell_log2_y);
      rows = span_of(COL_W'(fetch_row), cell_log2);
      even_row = rows.first[0] ? 5'(rows.second) : 5'(rows.first);
      odd_row = rows.first[0] ? 5'(rows.first) : 5'(rows.second);

      fetch_slot <= fetch_row[1];
      fetch_cfa_lane_b <= regs_all_frame[frame_ctx].cfa[0];
      fetch_cfa_pair <= regs_all_frame[frame_ctx].cfa[1];
      fetch_first_odd <= rows.first[0];
      fetch_single <= rows.first == rows.second;
      fetch_first_weight <= rows.first_weight;
      fetch_second_weight <= rows.second_weight;
      fetch_shift <= 4'd8 - cell_log2;
      for (int unsigned pair = 0; pair < 2; pair++) begin
        logic [ 6:0] block;
        logic [10:0] even_line;
        logic [10:0] odd_line;
        block = 7'({frame_bank, pair[0]});
        even_line = 11'(block << 3) + 11'(block) + 11'(even_row[4:1]);
        odd_line = 11'(block << 3) + 11'(odd_row[4:1]);
        fetch_even_base[pair] <= lsc_addr_t'((even_line << 4) + even_line);
        fetch_odd_base[pair] <= lsc_addr_t'((odd_line << 4) + odd_line);
        fetch_even_entry_base[pair] <= (pair[0] ? lsc_entry_t'(2 * LSC_CHANNEL_ENTRIES) : '0) +
            (lsc_entry_t'(even_row) << 4) + lsc_entry_t'(even_row);
        fetch_odd_entry_base[pair] <= (pair[0] ? lsc_entry_t'(2 * LSC_CHANNEL_ENTRIES) : '0) +
            (lsc_entry_t'(odd_row) << 4) + lsc_entry_t'(odd_row);
      end
    end
  end

  // READ ADDRESSES
  // The addresses count in flops, so that no adder sits between the fetch and the RAM pins.
  always_ff @(posedge clk) begin
    if (fetch_state == FETCH_SETUP) begin
      fetch_even_addr  <= fetch_even_base[0];
      fetch_odd_addr   <= fetch_odd_base[0];
      fetch_even_entry <= fetch_even_entry_base[0];
      fetch_odd_entry  <= fetch_odd_entry_base[0];
    end else if (fetch_state == FETCH_READ) begin
      if (fetch_node == LAST_NODE) begin
        fetch_even_addr  <= fetch_even_base[1];
        fetch_odd_addr   <= fetch_odd_base[1];
        fetch_even_entry <= fetch_even_entry_base[1];
        fetch_odd_entry  <= fetch_odd_entry_base[1];
      end else begin
        fetch_even_addr  <= fetch_even_addr + 1'b1;
        fetch_odd_addr   <= fetch_odd_addr + 1'b1;
        fetch_even_entry <= fetch_even_entry + 1'b1;
        fetch_odd_entry  <= fetch_odd_entry + 1'b1;
      end
    end
  end

  // INTERPOLATOR JOBS
  // Bayer and 2x2: pass h serves the row of the pair that uses channel pair h, one lane per
  // codeword. 4x4: pass 0 gives R and G of the RB row and G of the IR row, pass 1 gives B of
  // the RB row and IR of the IR row.
  function automatic interp_job_t job_of(input logic pass, input int unsigned interpolator);
    interp_job_t job;
    logic rb_row;
    logic rb_lane;
    rb_row = frame_rb_row;
    rb_lane = frame_rb_lane;
    job = '0;
    if (!frame_rgbir4) begin
      job.target.enable = interpolator < 2;
      job.target.row = pass ^ fetch_cfa_pair;
      job.target.lane = interpolator[0];
      job.codeword = fetch_cfa_lane_b ^ interpolator[0];
    end else if (!pass) begin
      job.target.enable = 1'b1;
      job.target.row = (interpolator == 2) ? !rb_row : rb_row;
      job.target.lane = (interpolator == 1) ? !rb_lane : rb_lane;
      job.codeword = interpolator != 0;
    end else begin
      job.target.enable = interpolator < 2;
      job.target.row = (interpolator == 0) ? rb_row : !rb_row;
      job.target.blue = interpolator == 0;
      job.target.lane = !rb_lane;
      job.codeword = interpolator == 0;
    end
    // Row 1 of the pair lies one row further into the same cell.
    job.first_weight  = fetch_first_weight - lsc_weight_t'(job.target.row);
    job.second_weight = fetch_second_weight + lsc_weight_t'(job.target.row);
    return job;
  endfunction

  // The jobs of a pass are loaded before its first word returns and held in flops, so the
  // multiplies see no select of their own.
  always_ff @(posedge clk) begin
    for (int unsigned interpolator = 0; interpolator < INTERPOLATORS; interpolator++) begin
      if (fetch_state == FETCH_SETUP) begin
        interp_job[interpolator] <= job_of(1'b0, interpolator);
      end else if (table_fetch_valid && return_node == LAST_NODE) begin
        interp_job[interpolator] <= job_of(1'b1, interpolator);
      end
    end
  end

  // VERTICAL INTERPOLATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_valid_f4 <= 1'b0;
      return_node <= '0;
      return_pass <= 1'b0;
    end else if (ctrl_all_abort) begin
      interp_valid_f4 <= 1'b0;
      return_node <= '0;
      return_pass <= 1'b0;
    end else begin
      interp_valid_f4 <= table_fetch_valid;
      if (table_fetch_valid) begin
        return_node <= (return_node == LAST_NODE) ? '0 : return_node + 1'b1;
        if (return_node == LAST_NODE) return_pass <= !return_pass;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_fetch_valid) begin
      interp_node_f4 <= return_node;
      interp_last_f4 <= return_pass && return_node == LAST_NODE;
      for (int unsigned interpolator = 0; interpolator < INTERPOLATORS; interpolator++) begin
        logic codeword;
        lsc_gain_t first_gain;
        lsc_gain_t second_gain;
        interp_target_f4[interpolator] <= interp_job[interpolator].target;
        codeword = interp_job[interpolator].codeword;
        first_gain = fetch_first_odd ? table_fetch_odd_gain[codeword] : table_fetch_even_gain[codeword];
        second_gain = fetch_first_odd ? table_fetch_even_gain[codeword] : table_fetch_odd_gain[codeword];
        if (fetch_single) second_gain = first_gain;
        interp_first_f4[interpolator] <=
            product_t'(first_gain) * product_t'(interp_job[interpolator].first_weight);
        interp_second_f4[interpolator] <=
            product_t'(second_gain) * product_t'(interp_job[interpolator].second_weight);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (interp_valid_f4) begin
      for (int unsigned interpolator = 0; interpolator < INTERPOLATORS; interpolator++) begin
        gain_target_t  target;
        lsc_row_gain_t value;
        target = interp_target_f4[interpolator];
        value = lsc_row_gain_t'((interp_first_f4[interpolator] + interp_second_f4[interpolator]) <<
                                fetch_shift);
        if (target.enable && target.blue) begin
          blue_gain[fetch_slot][interp_node_f4] <= value;
        end else if (target.enable) begin
          row_gain[fetch_slot][target.row][target.lane][interp_node_f4] <= value;
        end
      end
    end
  end

  // HORIZONTAL POSITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid_s3 <= 1'b0;
      pixel_valid_s4 <= 1'b0;
      pixel_valid_s5 <= 1'b0;
      pixel_valid_s6 <= 1'b0;
    end else if (ctrl_all_abort) begin
      pixel_valid_s3 <= 1'b0;
      pixel_valid_s4 <= 1'b0;
      pixel_valid_s5 <= 1'b0;
      pixel_valid_s6 <= 1'b0;
    end else begin
      pixel_valid_s3 <= fe_lsc_valid_s2;
      pixel_valid_s4 <= pixel_valid_s3;
      pixel_valid_s5 <= pixel_valid_s4;
      pixel_valid_s6 <= pixel_valid_s5;
    end
  end

  // A pair slot is free once the second row of its pair has read its last gain.
  assign slot_release = pixel_valid_s3 && pixel_eol_s3 && pixel_row_s3[0];

  always_ff @(posedge clk) begin
    if (fe_lsc_valid_s2) begin
      pixel_ctx_s3  <= fe_lsc_ctx_s2;
      pixel_row_s3  <= fe_lsc_row_s2;
      pixel_blue_s3 <= fe_lsc_blue_s2;
      pixel_eol_s3  <= fe_lsc_eol_s2;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_span_s3[lane] <= span_of({fe_lsc_beat_s2, lane[0]},
                                       lsc_cell_log2(regs_fe_cfg[fe_lsc_ctx_s2].lsc_cell_log2_x));
      end
    end
  end

  // ROW GAINS OF THE TWO NODES
  // Node indices never pass 16; the explicit select keeps synthesis from
  // guessing at indices 17 to 31.
  function automatic lsc_row_gain_t row_gain_at(input logic [1:0] row, input logic lane,
                                                input logic blue, input lsc_node_t node);
    lsc_row_gain_t value;
    value = '0;
    for (int unsigned index = 0; index < LSC_NODES; index++) begin
      if (node == lsc_node_t'(index)) begin
        value = blue ? blue_gain[row[1]][index] : row_gain[row[1]][row[0]][lane][index];
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (pixel_valid_s3) begin
      pixel_ctx_s4 <= pixel_ctx_s3;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_first_s4[lane] <= row_gain_at(
            pixel_row_s3, lane[0], pixel_blue_s3[lane], pixel_span_s3[lane].first
        );
        pixel_second_s4[lane] <= row_gain_at(
            pixel_row_s3, lane[0], pixel_blue_s3[lane], pixel_span_s3[lane].second
        );
        pixel_first_weight_s4[lane] <= pixel_span_s3[lane].first_weight;
        pixel_second_weight_s4[lane] <= pixel_span_s3[lane].second_weight;
      end
    end
  end

  // The row gain is 20 bits, so each product is split in halves of 10.
  always_ff @(posedge clk) begin
    if (pixel_valid_s4) begin
      pixel_ctx_s5 <= pixel_ctx_s4;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_first_high_s5[lane] <= part_t'(pixel_first_s4[lane][LSC_ROW_GAIN_W-1:HALF_W]) *
            part_t'(pixel_first_weight_s4[lane]);
        pixel_first_low_s5[lane] <= part_t'(pixel_first_s4[lane][HALF_W-1:0]) *
            part_t'(pixel_first_weight_s4[lane]);
        pixel_second_high_s5[lane] <= part_t'(pixel_second_s4[lane][LSC_ROW_GAIN_W-1:HALF_W]) *
            part_t'(pixel_second_weight_s4[lane]);
        pixel_second_low_s5[lane] <= part_t'(pixel_second_s4[lane][HALF_W-1:0]) *
            part_t'(pixel_second_weight_s4[lane]);
      end
    end
  end

  // HORIZONTAL SUM AND ROUNDING
  always_ff @(posedge clk) begin
    if (pixel_valid_s5) begin
      logic [3:0] cell_log2;
      cell_log2 = lsc_cell_log2(regs_fe_cfg[pixel_ctx_s5].lsc_cell_log2_x);
      pixel_ctx_s6 <= pixel_ctx_s5;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_high_s6[lane] <= sum_t'(pixel_first_high_s5[lane]) + sum_t'(pixel_second_high_s5[lane]);
        pixel_low_s6[lane] <= sum_t'(pixel_first_low_s5[lane]) + sum_t'(pixel_second_low_s5[lane]) +
            (sum_t'(1) << (cell_log2 + 1'b1));
      end
    end
  end

  // Every reader gets its own copy of the gain register, kept apart in synthesis, because
  // each one drives the partial products of a multiply.
  (* keep *)
  shading_gain_t [LANES-1:0][COPIES-1:0] gain_q;

  always_ff @(posedge clk) begin
    if (pixel_valid_s6) begin
      logic [3:0] cell_log2;
      cell_log2 = lsc_cell_log2(regs_fe_cfg[pixel_ctx_s6].lsc_cell_log2_x);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        interp_t interpolated;
        interpolated = (interp_t'(pixel_high_s6[lane]) << HALF_W) + interp_t'(pixel_low_s6[lane]);
        for (int unsigned copy = 0; copy < COPIES; copy++) begin
          gain_q[lane][copy] <= regs_fe_cfg[pixel_ctx_s6].lsc_enable ?
              shading_gain_t'(interpolated >> (cell_log2 + 4'd2)) : GAIN_ONE;
        end
      end
    end
  end

  assign lsc_fe_gain_s7 = gain_q;

endmodule
