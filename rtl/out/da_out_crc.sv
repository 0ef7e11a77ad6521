// CRC-32 of one plane's bytes and the queue of finished frames.
module da_out_crc
  import da_pkg::*;
  import da_out_pkg::*;
#(
    parameter int unsigned ITEM_SAMPLES = 2,
    parameter int unsigned FRAME_DEPTH  = 2   // frames in flight
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // SAMPLES AS THE WRITER TAKES THEM
    input logic                    in_valid,
    input logic                    in_item_valid,  // low on a beat that only carries marks
    input yuv_t [ITEM_SAMPLES-1:0] in_item,
    input logic                    in_sof,
    input logic                    in_eof,

    // FINISHED FRAMES
    output logic crc_valid,
    output crc_t crc,
    input  logic crc_pop
);

  localparam int unsigned CONTAINER_W = 16;
  localparam int unsigned ITEM_BITS = ITEM_SAMPLES * CONTAINER_W;

  crc_t                             running;
  crc_t                             start;
  crc_t                             step;
  crc_t                             next;
  logic [            ITEM_BITS-1:0] bytes;
  logic                             push;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                             push_ready;  // at most FRAME_DEPTH frames are open
  logic [$clog2(FRAME_DEPTH+1)-1:0] queued;
  /* verilator lint_on UNUSEDSIGNAL */

  // Little-endian containers, sample << 6, the first at the lower address.
  for (genvar sample = 0; sample < ITEM_SAMPLES; sample ++) begin : g_container
    assign bytes[sample*CONTAINER_W+:CONTAINER_W] = {in_item[sample], (CONTAINER_W - YUV_W)'(0)};
  end

  // Reflected CRC, bit 0 of the item first.
  always_comb begin
    step = start ^ crc_t'(bytes);
    for (int unsigned index = 0; index < ITEM_BITS; index++) begin
      step = step[0] ? ((step >> 1) ^ CRC_POLY_REFLECTED) : (step >> 1);
    end
  end

  assign start = in_sof ? CRC_INIT : running;
  assign next  = in_item_valid ? step : start;
  assign push  = in_valid && in_eof && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= CRC_INIT;
    end else if (in_valid && !clear) begin
      running <= next;
    end
  end

  // FRAME QUEUE
  da_fifo #(
      .WIDTH(CRC_W),
      .DEPTH(FRAME_DEPTH)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (~next),
      .out_valid(crc_valid),
      .out_ready(crc_pop),
      .out_data (crc),
      .count    (queued)
  );

endmodule
