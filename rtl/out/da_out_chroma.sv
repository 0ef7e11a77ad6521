// 4:2:0 chroma: 2 x 2 averages through one protected chroma row buffer.
module da_out_chroma
  import da_pkg::*;
  import da_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // PIXELS OF A BEAT
    input logic              in_valid,
    input yuv_t  [LANES-1:0] in_u,
    input yuv_t  [LANES-1:0] in_v,
    input mark_t             in_mark,
    input logic              in_ctx,
    input logic              in_odd,

    // UV PAIRS OF ODD ROWS
    output logic  out_valid,
    output item_t out_item,   // [0] U, [1] V
    output mark_t out_mark,   // sof on the first pair of the frame
    output logic  out_ctx,

    // EVENTS
    output event_count_t out_regs_chroma_corrected,
    output event_count_t out_regs_chroma_uncorrectable
);

  localparam int unsigned SUM_W = YUV_W + 1;
  localparam int unsigned QUAD_W = YUV_W + 2;
  localparam int unsigned CODE_W = 2 * secded_width(SUM_W);
  localparam int unsigned RAM_W = 2 * CODE_W;
  localparam int unsigned RAM_DEPTH = MAX_BEATS / 2;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned STAGES = 4;  // access, read data, decode, average

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [CODE_W-1:0] code_t;

  typedef struct packed {
    sum_t hu;
    sum_t hv;
    mark_t mark;
    logic ctx;
    logic odd;
    beat_idx_t column;
  } side_t;

  logic        [    STAGES-1:0] valid_q;
  side_t       [    STAGES-1:0] side_q;
  code_t                        code;
  code_t                        code_s1;
  beat_idx_t                    next_column;
  beat_idx_t                    column;
  code_t                        held_code;

  logic                         ram_en;
  logic                         ram_we;
  logic        [RAM_ADDR_W-1:0] ram_addr;
  logic        [     RAM_W-1:0] ram_wdata;
  logic        [     RAM_W-1:0] ram_rdata;
  logic                         read_s2;
  logic                         read_s3;
  logic        [     RAM_W-1:0] word_s3;

  sum_t        [           1:0] stored_hu;
  sum_t        [           1:0] stored_hv;
  ecc_status_t [           1:0] status_hu;
  ecc_status_t [           1:0] status_hv;
  sum_t        [           1:0] stored_hu_s4;
  sum_t        [           1:0] stored_hv_s4;
  logic        [           1:0] lost_hu_s4;
  logic        [           1:0] lost_hv_s4;

  logic                         half;
  sum_t                         upper_hu;
  sum_t                         upper_hv;
  quad_t                        quad_u;
  quad_t                        quad_v;
  logic                         frame_open;

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // COLUMN OF THE BEAT
  assign column = in_mark.sof ? '0 : next_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_column <= '0;
    end else if (clear) begin
      next_column <= '0;
    end else if (in_valid) begin
      next_column <= in_mark.eol ? '0 : column + 1'b1;
    end
  end

  // HORIZONTAL SUMS, CODE AND SIDEBAND
  da_ecc_pair_enc #(
      .DATA_W(SUM_W)
  ) u_enc (
      .data_a(sum_t'(in_u[0]) + sum_t'(in_u[1])),
      .data_b(sum_t'(in_v[0]) + sum_t'(in_v[1])),
      .word  (code)
  );

  always_ff @(posedge clk) begin
    if (in_valid) code_s1 <= code;
  end

  always_ff @(posedge clk) begin
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) side_q[stage] <= side_q[stage-1];
    end
    if (in_valid) begin
      side_q[0] <= '{
          hu: sum_t'(in_u[0]) + sum_t'(in_u[1]),
          hv: sum_t'(in_v[0]) + sum_t'(in_v[1]),
          mark: in_mark,
          ctx: in_ctx,
          odd: in_odd,
          column: column
      };
    end
  end

  // ROW BUFFER ACCESS
  // Even rows write on odd beats and odd rows read on even beats, so the
  // single port never sees a read and a write in one cycle.
  assign ram_en    = valid_q[0] && (side_q[0].odd ? !side_q[0].column[0] : side_q[0].column[0]);
  assign ram_we    = valid_q[0] && !side_q[0].odd;
  assign ram_addr  = RAM_ADDR_W'(side_q[0].column >> 1);
  assign ram_wdata = {code_s1, held_code};

  always_ff @(posedge clk) begin
    if (valid_q[0] && !side_q[0].odd && !side_q[0].column[0]) held_code <= code_s1;
  end

  da_ram_sp #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_row_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2 <= 1'b0;
      read_s3 <= 1'b0;
    end else if (clear) begin
      read_s2 <= 1'b0;
      read_s3 <= 1'b0;
    end else begin
      read_s2 <= ram_en && !ram_we;
      read_s3 <= read_s2;
    end
  end

  // READ DATA REGISTER
  always_ff @(posedge clk) begin
    if (read_s2) word_s3 <= ram_rdata;
  end

  // DECODE
  for (genvar beat = 0; beat < 2; beat++) begin : g_decode
    da_ecc_pair_dec #(
        .DATA_W(SUM_W)
    ) u_dec (
        .word    (word_s3[beat*CODE_W+:CODE_W]),
        .data_a  (stored_hu[beat]),
        .data_b  (stored_hv[beat]),
        .status_a(status_hu[beat]),
        .status_b(status_hv[beat])
    );
  end

  always_ff @(posedge clk) begin
    if (read_s3) begin
      stored_hu_s4 <= stored_hu;
      stored_hv_s4 <= stored_hv;
      lost_hu_s4   <= {status_hu[1].uncorrectable, status_hu[0].uncorrectable};
      lost_hv_s4   <= {status_hv[1].uncorrectable, status_hv[0].uncorrectable};
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_regs_chroma_corrected     <= '0;
      out_regs_chroma_uncorrectable <= '0;
    end else if (read_s3 && !clear) begin
      out_regs_chroma_corrected <= event_count_t'(status_hu[0].corrected) +
                                   event_count_t'(status_hv[0].corrected) +
                                   event_count_t'(status_hu[1].corrected) +
                                   event_count_t'(status_hv[1].corrected);
      out_regs_chroma_uncorrectable <= event_count_t'(status_hu[0].uncorrectable) +
                                       event_count_t'(status_hv[0].uncorrectable) +
                                       event_count_t'(status_hu[1].uncorrectable) +
                                       event_count_t'(status_hv[1].uncorrectable);
    end else begin
      out_regs_chroma_corrected     <= '0;
      out_regs_chroma_uncorrectable <= '0;
    end
  end

  // VERTICAL AVERAGE
  // An uncorrectable stored sum is replaced by the odd row's own sum.
  assign half     = side_q[STAGES-1].column[0];
  assign upper_hu = lost_hu_s4[half] ? side_q[STAGES-1].hu : stored_hu_s4[half];
  assign upper_hv = lost_hv_s4[half] ? side_q[STAGES-1].hv : stored_hv_s4[half];
  assign quad_u   = quad_t'(side_q[STAGES-1].hu) + quad_t'(upper_hu) + quad_t'(2);
  assign quad_v   = quad_t'(side_q[STAGES-1].hv) + quad_t'(upper_hv) + quad_t'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      frame_open <= 1'b0;
    end else if (clear) begin
      out_valid  <= 1'b0;
      frame_open <= 1'b0;
    end else begin
      out_valid <= valid_q[STAGES-1] && side_q[STAGES-1].odd;
      if (valid_q[STAGES-1]) begin
        if (side_q[STAGES-1].mark.sof) begin
          frame_open <= 1'b1;
        end else if (side_q[STAGES-1].odd) begin
          frame_open <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES-1] && side_q[STAGES-1].odd) begin
      out_item[0]  <= yuv_t'(quad_u >> 2);
      out_item[1]  <= yuv_t'(quad_v >> 2);
      out_mark.sof <= frame_open;
      out_mark.eol <= side_q[STAGES-1].mark.eol;
      out_mark.eof <= side_q[STAGES-1].mark.eof;
      out_ctx      <= side_q[STAGES-1].ctx;
    end
  end

endmodule
