// Two-entry registered skid buffer between units.
module da_skid #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid;
  logic             spare_valid;
  logic [WIDTH-1:0] spare_data;
  logic             in_take;
  logic             main_load;

  assign in_take   = in_valid && in_ready;
  assign main_load = !main_valid || out_ready;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (clear) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (main_load) begin
      main_valid  <= spare_valid || in_take;
      spare_valid <= 1'b0;
    end else if (in_take) begin
      spare_valid <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (main_load && (spare_valid || in_take)) begin
      out_data <= spare_valid ? spare_data : in_data;
    end
    if (!main_load && in_take) begin
      spare_data <= in_data;
    end
  end

  assign in_ready  = !spare_valid;
  assign out_valid = main_valid;

endmodule
