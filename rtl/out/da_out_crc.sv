// CRC-32 of one plane's bytes and the queue of finished frames.
module da_out_crc
  import da_pkg::*;
  import da_out_pkg::*;
#(
    parameter int unsigned FRAME_DEPTH = 2  // frames in flight
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // SAMPLES AS THE WRITER TAKES THEM
    input logic  in_valid,
    input item_t in_item,
    input logic  in_sof,
    input logic  in_eof,

    // FINISHED FRAMES
    output logic crc_valid,
    output crc_t crc,
    input  logic crc_pop
);

  localparam int unsigned CONTAINER_W = 16;

  crc_t                             running;
  crc_t                             start;
  crc_t                             step;
  logic [                     31:0] bytes;
  logic                             push;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                             push_ready;  // at most FRAME_DEPTH frames are open
  logic [$clog2(FRAME_DEPTH+1)-1:0] queued;
  /* verilator lint_on UNUSEDSIGNAL */

  // Two little-endian containers, sample << 6, the first at the lower address.
  assign bytes = {in_item[1], (CONTAINER_W - YUV_W)'(0), in_item[0], (CONTAINER_W - YUV_W)'(0)};

  assign start = in_sof ? CRC_INIT : running;
  assign step  = crc_step(start, bytes);
  assign push  = in_valid && in_eof && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= CRC_INIT;
    end else if (in_valid && !clear) begin
      running <= step;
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
      .in_data  (~step),
      .out_valid(crc_valid),
      .out_ready(crc_pop),
      .out_data (crc),
      .count    (queued)
  );

endmodule
