// Assertions bound into every da_out_crc.
module da_out_crc_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_sof,
    input logic in_eof,
    input logic crc_valid,
    input logic crc_pop
);

  logic frame_open;  // a start-of-frame item came and its last item not yet

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
    end else if (clear) begin
      frame_open <= 1'b0;
    end else if (in_valid) begin
      frame_open <= !in_eof;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // A FRAME-DONE TAKES A QUEUED FRAME
  assert property (crc_pop |-> crc_valid)
  else $error("da_out_crc %m: frame done with no signature queued");

  // ITEMS BELONG TO A STARTED FRAME
  assert property (in_valid && !in_sof |-> frame_open)
  else $error("da_out_crc %m: item outside a frame");

endmodule

bind da_out_crc da_out_crc_checker u_crc_checker (.*);
