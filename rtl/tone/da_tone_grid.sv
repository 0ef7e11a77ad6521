// Next and active zone-gain grids of the local tone stage.
module da_tone_grid
  import da_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // FRAME START
    input logic             take_sof,         // a start-of-frame beat is taken
    input logic             frame_local,      // TONE_CTRL[1] of its context
    input logic [COL_W-1:0] frame_width,
    input logic [ROW_W-1:0] frame_height,
    input logic [      1:0] zone_width_code,
    input logic [      1:0] zone_height_code,

    // GAINS OF THE NEXT FRAME
    input logic  stats_tone_gain_valid,
    input zone_t stats_tone_gain_zone,
    input gain_t stats_tone_gain,
    input logic  stats_tone_built,

    output gain_t [ZONES-1:0] active_gain
);

  typedef struct packed {
    logic [COL_W-1:0] width;
    logic [ROW_W-1:0] height;
    logic [1:0] zone_width_code;
    logic [1:0] zone_height_code;
  } layout_t;

  layout_t layout;
  layout_t last_layout_q;  // layout of the frame before
  logic    built_q;
  logic    built;
  logic    use_next;

  gain_t [ZONES-1:0] next_gain;

  assign layout = '{
          width: frame_width,
          height: frame_height,
          zone_width_code: zone_width_code,
          zone_height_code: zone_height_code
      };

  // BUILD SINCE THE LAST FRAME START
  // A pulse in the cycle of the take still belongs to the frame before.
  assign built = built_q || stats_tone_built;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      built_q <= 1'b0;
    end else if (ctrl_all_abort || take_sof) begin
      built_q <= 1'b0;
    end else if (stats_tone_built) begin
      built_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_layout_q <= '0;
    end else if (take_sof) begin
      last_layout_q <= layout;
    end
  end

  assign use_next = frame_local && built && (layout == last_layout_q);

  // NEXT GRID
  // Only zones inside the frame's grid are read, and a build writes every one of them
  // before use_next can be set, so the grid needs no reset.
  always_ff @(posedge clk) begin
    if (stats_tone_gain_valid && !ctrl_all_abort) begin
      next_gain[stats_tone_gain_zone] <= stats_tone_gain;
    end
  end

  // ACTIVE GRID
  always_ff @(posedge clk) begin
    if (take_sof) begin
      active_gain <= use_next ? next_gain : {ZONES{GAIN_UNITY}};
    end
  end

endmodule
