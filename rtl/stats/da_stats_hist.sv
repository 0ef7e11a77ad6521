// Live luminance histogram in flops, two pixels per clock.
module da_stats_hist
  import da_pkg::*;
  import da_stats_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             pixel_hist_valid_s3,
    input bin_t [LANES-1:0] pixel_hist_bin_s3,
    input logic             ctrl_hist_clear,      // abort or copy complete

    // COPY READ
    input  logic                    copy_hist_read_c0,
    input  bin_t                    copy_hist_index_c0,
    output logic [HIST_COUNT_W-1:0] hist_copy_count_c1
);

  logic [HIST_BINS-1:0][HIST_COUNT_W-1:0] count_q;

  // Both pixels of a beat can land in one bin, so each counter adds 0, 1 or 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (ctrl_hist_clear) begin
      count_q <= '0;
    end else if (pixel_hist_valid_s3) begin
      for (int unsigned bin = 0; bin < HIST_BINS; bin++) begin
        count_q[bin] <= count_q[bin] + HIST_COUNT_W'(pixel_hist_bin_s3[0] == bin_t'(bin)) +
            HIST_COUNT_W'(pixel_hist_bin_s3[1] == bin_t'(bin));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_hist_read_c0) hist_copy_count_c1 <= count_q[copy_hist_index_c0];
  end

endmodule
