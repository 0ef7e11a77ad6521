// Zone pair and weight of one pixel position along one axis of the gain grid.
module da_tone_locate #(
    parameter int unsigned POSITION_W = 13
) (
    input  logic [POSITION_W-1:0] position,
    input  logic [           1:0] zone_code,    // zone size 32 << code
    input  logic [           3:0] zone_last,    // last zone in the frame, NX - 1 or NY - 1
    output logic [           3:0] zone_first,
    output logic [           3:0] zone_second,
    output logic [           7:0] fraction
);

  localparam int unsigned ZONE_LOG_MIN = 5;
  localparam int unsigned OFFSET_W = POSITION_W + 1;
  localparam int unsigned INDEX_W = POSITION_W - ZONE_LOG_MIN;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [INDEX_W-1:0] index_t;

  offset_t offset;
  index_t  index;
  logic    [7:0] below;

  // OFFSET FROM THE FIRST ZONE CENTRE
  assign offset = offset_t'({1'b0, position}) - (offset_t'(16) <<< zone_code);
  assign index  = index_t'(offset >>> (ZONE_LOG_MIN + 32'(zone_code)));
  assign below  = 8'(offset) & ((8'd32 << zone_code) - 8'd1);

  // CLAMP AT THE EDGES
  always_comb begin
    if (offset < 0) begin
      zone_first  = '0;
      zone_second = '0;
      fraction    = '0;
    end else if (index >= index_t'(zone_last)) begin
      zone_first  = zone_last;
      zone_second = zone_last;
      fraction    = '0;
    end else begin
      zone_first  = 4'(index);
      zone_second = 4'(index) + 4'd1;
      fraction    = below;
    end
  end

endmodule
