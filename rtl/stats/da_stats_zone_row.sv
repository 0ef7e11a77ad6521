// Zone sums of the zone row being collected, one set per zone column.
module da_stats_zone_row
  import da_pkg::*;
  import da_stats_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       pixel_row_valid_s3,
    input beat_sums_t pixel_row_sums_s3,
    input zone_axis_t pixel_row_zone_x_s3,
    input logic       ctrl_row_clear,       // abort or zone row stored

    // ZONE ROW READS
    input zone_axis_t issue_row_zone_x,
    output logic [STATS_SUM_W-1:0] row_issue_ysum,
    output logic [STATS_COUNT_W-1:0] row_issue_pixels,
    input zone_axis_t write_row_zone_x,
    output zone_sums_t row_write_sums
);

  zone_sums_t [ZONES_X-1:0] sums_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_q <= '0;
    end else if (ctrl_row_clear) begin
      sums_q <= '0;
    end else if (pixel_row_valid_s3) begin
      sums_q[pixel_row_zone_x_s3].rsum <= sums_q[pixel_row_zone_x_s3].rsum +
          STATS_SUM_W'(pixel_row_sums_s3.r);
      sums_q[pixel_row_zone_x_s3].gsum <= sums_q[pixel_row_zone_x_s3].gsum +
          STATS_SUM_W'(pixel_row_sums_s3.g);
      sums_q[pixel_row_zone_x_s3].bsum <= sums_q[pixel_row_zone_x_s3].bsum +
          STATS_SUM_W'(pixel_row_sums_s3.b);
      sums_q[pixel_row_zone_x_s3].awb_count <= sums_q[pixel_row_zone_x_s3].awb_count +
          STATS_COUNT_W'(pixel_row_sums_s3.awb_count);
      sums_q[pixel_row_zone_x_s3].ysum <= sums_q[pixel_row_zone_x_s3].ysum +
          STATS_SUM_W'(pixel_row_sums_s3.y);
      sums_q[pixel_row_zone_x_s3].pixels <= sums_q[pixel_row_zone_x_s3].pixels +
          STATS_COUNT_W'(LANES);
    end
  end

  assign row_issue_ysum   = sums_q[issue_row_zone_x].ysum;
  assign row_issue_pixels = sums_q[issue_row_zone_x].pixels;
  assign row_write_sums   = sums_q[write_row_zone_x];

endmodule
