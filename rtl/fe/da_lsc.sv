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
    input  logic                                  fe_lsc_odd_row_s2,
    input  logic                                  fe_lsc_ctx_s2,
    input  logic                                  fe_lsc_eol_s2,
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
  table_bank_t frame_bank;
  row_t fetch_row;
  logic [1:0] rows_ready;
  logic [1:0] slots_free;
  logic slot_release;
  logic fetch_start;
  logic fetch_done;

  // ROW SETTINGS OF THE FETCH
  logic fetch_slot;
  logic fetch_lane_b;  // lane 0 reads codeword B
  logic fetch_first_odd;  // node row j0 is in the odd RAM
  logic fetch_single;  // j0 = j1 = 16
  lsc_weight_t fetch_first_weight;
  lsc_weight_t fetch_second_weight;
  logic [3:0] fetch_shift;
  lsc_addr_t fetch_even_base;
  lsc_addr_t fetch_odd_base;
  lsc_entry_t fetch_even_entry;
  lsc_entry_t fetch_odd_entry;
  lsc_node_t fetch_node;
  lsc_node_t return_node;

  logic table_fetch_valid;
  lsc_gain_t [1:0] table_fetch_even_gain;
  lsc_gain_t [1:0] table_fetch_odd_gain;
  fault_t table_fe_fault;

  logic interp_valid_f4;
  lsc_node_t interp_node_f4;
  product_t [LANES-1:0] interp_first_f4;
  product_t [LANES-1:0] interp_second_f4;

  lsc_row_gain_t [1:0][LANES-1:0][LSC_NODES-1:0] row_gain;

  // PIXEL PATH
  logic pixel_valid_s3;
  logic pixel_valid_s4;
  logic pixel_valid_s5;
  logic pixel_valid_s6;
  logic pixel_ctx_s3;
  logic pixel_ctx_s4;
  logic pixel_ctx_s5;
  logic pixel_ctx_s6;
  logic pixel_odd_row_s3;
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
      .fetch_table_even_addr   (fetch_even_base + lsc_addr_t'(fetch_node)),
      .fetch_table_odd_addr    (fetch_odd_base + lsc_addr_t'(fetch_node)),
      .fetch_table_even_entry  (fetch_even_entry + lsc_entry_t'(fetch_node)),
      .fetch_table_odd_entry   (fetch_odd_entry + lsc_entry_t'(fetch_node)),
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

  // ROW FETCH SEQUENCE
  assign fetch_start = fetch_state == FETCH_IDLE && frame_active && slots_free != '0 &&
      fetch_row < regs_all_frame[frame_ctx].height;
  assign fetch_done = (fetch_state == FETCH_SETUP && !regs_fe_cfg[frame_ctx].lsc_enable) ||
      (interp_valid_f4 && interp_node_f4 == LAST_NODE);
  assign lsc_fe_row_ready = rows_ready != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      frame_active <= 1'b0;
      frame_ctx <= 1'b0;
      frame_bank <= '0;
      fetch_row <= '0;
      rows_ready <= '0;
      slots_free <= 2'd2;
      fetch_node <= '0;
    end else if (ctrl_all_abort) begin
      fetch_state <= FETCH_IDLE;
      frame_active <= 1'b0;
      fetch_row <= '0;
      rows_ready <= '0;
      slots_free <= 2'd2;
      fetch_node <= '0;
    end else begin
      if (fe_lsc_frame_start) begin
        frame_active <= 1'b1;
        frame_ctx <= fe_lsc_frame_ctx;
        frame_bank <= fe_lsc_frame_bank;
        fetch_row <= '0;
      end

      case (fetch_state)
        FETCH_IDLE: if (fetch_start) fetch_state <= FETCH_SETUP;
        FETCH_SETUP: begin
          fetch_node  <= '0;
          fetch_state <= regs_fe_cfg[frame_ctx].lsc_enable ? FETCH_READ : FETCH_IDLE;
        end
        FETCH_READ: begin
          fetch_node <= fetch_node + 1'b1;
          if (fetch_node == LAST_NODE) fetch_state <= FETCH_DRAIN;
        end
        FETCH_DRAIN: if (fetch_done) fetch_state <= FETCH_IDLE;
        default: fetch_state <= FETCH_IDLE;
      endcase

      // The context may be refilled for a later frame once this one is done,
      // so the fetch stops at the last row rather than watching the height.
      if (fetch_done) begin
        fetch_row <= fetch_row + 1'b1;
        if (fetch_row == regs_all_frame[frame_ctx].height - 1'b1) frame_active <= 1'b0;
      end
      rows_ready <= rows_ready + 2'(fetch_done) - 2'(fe_lsc_row_start);
      slots_free <= slots_free + 2'(slot_release) - 2'(fetch_start);
    end
  end

  // ROW SETUP
  always_ff @(posedge clk) begin
    if (fetch_start) begin
      span_t rows;
      logic [4:0] even_row;
      logic [4:0] odd_row;
      logic [6:0] block;
      logic [10:0] even_line;
      logic [10:0] odd_line;
      rows = span_of(COL_W'(fetch_row), lsc_cell_log2(regs_fe_cfg[frame_ctx].lsc_cell_log2_y));
      even_row = rows.first[0] ? 5'(rows.second) : 5'(rows.first);
      odd_row = rows.first[0] ? 5'(rows.first) : 5'(rows.second);
      block = 7'({frame_bank, fetch_row[0] ^ regs_all_frame[frame_ctx].cfa[1]});
      even_line = 11'(block << 3) + 11'(block) + 11'(even_row[4:1]);
      odd_line = 11'(block << 3) + 11'(odd_row[4:1]);

      fetch_slot <= fetch_row[0];
      fetch_lane_b <= regs_all_frame[frame_ctx].cfa[0];
      fetch_first_odd <= rows.first[0];
      fetch_single <= rows.first == rows.second;
      fetch_first_weight <= rows.first_weight;
      fetch_second_weight <= rows.second_weight;
      fetch_shift <= 4'd8 - lsc_cell_log2(regs_fe_cfg[frame_ctx].lsc_cell_log2_y);
      fetch_even_base <= lsc_addr_t'((even_line << 4) + even_line);
      fetch_odd_base <= lsc_addr_t'((odd_line << 4) + odd_line);
      fetch_even_entry <= (block[0] ? lsc_entry_t'(2 * LSC_CHANNEL_ENTRIES) : '0) +
          (lsc_entry_t'(even_row) << 4) + lsc_entry_t'(even_row);
      fetch_odd_entry <= (block[0] ? lsc_entry_t'(2 * LSC_CHANNEL_ENTRIES) : '0) +
          (lsc_entry_t'(odd_row) << 4) + lsc_entry_t'(odd_row);
    end
  end

  // VERTICAL INTERPOLATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_valid_f4 <= 1'b0;
      return_node <= '0;
    end else if (ctrl_all_abort) begin
      interp_valid_f4 <= 1'b0;
      return_node <= '0;
    end else begin
      interp_valid_f4 <= table_fetch_valid;
      if (table_fetch_valid) begin
        return_node <= (return_node == LAST_NODE) ? '0 : return_node + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_fetch_valid) begin
      interp_node_f4 <= return_node;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic codeword;
        lsc_gain_t first_gain;
        lsc_gain_t second_gain;
        codeword = fetch_lane_b ^ lane[0];
        first_gain = fetch_first_odd ? table_fetch_odd_gain[codeword] : table_fetch_even_gain[codeword];
        second_gain = fetch_first_odd ? table_fetch_even_gain[codeword] : table_fetch_odd_gain[codeword];
        if (fetch_single) second_gain = first_gain;
        interp_first_f4[lane]  <= product_t'(first_gain) * product_t'(fetch_first_weight);
        interp_second_f4[lane] <= product_t'(second_gain) * product_t'(fetch_second_weight);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (interp_valid_f4) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        row_gain[fetch_slot][lane][interp_node_f4] <=
            lsc_row_gain_t'((interp_first_f4[lane] + interp_second_f4[lane]) << fetch_shift);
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

  assign slot_release = pixel_valid_s3 && pixel_eol_s3;

  always_ff @(posedge clk) begin
    if (fe_lsc_valid_s2) begin
      pixel_ctx_s3 <= fe_lsc_ctx_s2;
      pixel_odd_row_s3 <= fe_lsc_odd_row_s2;
      pixel_eol_s3 <= fe_lsc_eol_s2;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_span_s3[lane] <= span_of({fe_lsc_beat_s2, lane[0]},
                                       lsc_cell_log2(regs_fe_cfg[fe_lsc_ctx_s2].lsc_cell_log2_x));
      end
    end
  end

  // ROW GAINS OF THE TWO NODES
  // Node indices never pass 16; the explicit select keeps synthesis from
  // guessing at indices 17 to 31.
  function automatic lsc_row_gain_t row_gain_at(input logic slot, input logic lane,
                                                input lsc_node_t node);
    lsc_row_gain_t value;
    value = '0;
    for (int unsigned index = 0; index < LSC_NODES; index++) begin
      if (node == lsc_node_t'(index)) value = row_gain[slot][lane][index];
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (pixel_valid_s3) begin
      pixel_ctx_s4 <= pixel_ctx_s3;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_first_s4[lane] <= row_gain_at(pixel_odd_row_s3, lane[0], pixel_span_s3[lane].first);
        pixel_second_s4[lane] <= row_gain_at(pixel_odd_row_s3, lane[0], pixel_span_s3[lane].second);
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
