// Next grids of both cameras and the active zone-gain grid of the local tone stage.
module da_tone_grid
  import da_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // FRAME START
    input logic             take_sof,         // a start-of-frame beat is taken
    input logic             frame_camera,     // camera in its stamp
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
    input logic  stats_tone_camera,

    output gain_t [ZONES-1:0] active_gain
);

  typedef struct packed {
    logic [COL_W-1:0] width;
    logic [ROW_W-1:0] height;
    logic [1:0] zone_width_code;
    logic [1:0] zone_height_code;
  } layout_t;

  layout_t                          layout;
  layout_t [CAMERAS-1:0]            last_layout_q;  // layout of the camera's frame before
  logic    [CAMERAS-1:0]            built_q;
  logic    [CAMERAS-1:0]            built;
  logic    [CAMERAS-1:0]            use_next;

  gain_t   [CAMERAS-1:0][ZONES-1:0] next_gain;

  assign layout = '{
          width: frame_width,
          height: frame_height,
          zone_width_code: zone_width_code,
          zone_height_code: zone_height_code
      };

  // BUILD SINCE THE CAMERA'S LAST FRAME START
  // A pulse in the cycle of the take still belongs to the frame before.
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : gen_camera
    logic built_here;
    logic take_here;

    assign built_here = stats_tone_built && stats_tone_camera == 1'(camera);
    assign take_here = take_sof && frame_camera == 1'(camera);
    assign built[camera] = built_q[camera] || built_here;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        built_q[camera] <= 1'b0;
      end else if (ctrl_all_abort || take_here) begin
        built_q[camera] <= 1'b0;
      end else if (built_here) begin
        built_q[camera] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_layout_q[camera] <= '0;
      end else if (take_here) begin
        last_layout_q[camera] <= layout;
      end
    end

    // Each select compares with its own camera's layout and folds the camera in last, so the
    // grid load keeps the depth of one camera.
    assign use_next[camera] = frame_local && built[camera] && frame_camera == 1'(camera) &&
        (layout == last_layout_q[camera]);

    // NEXT GRID
    // Only zones inside the frame's grid are read, and a build writes every one of them
    // before use_next can be set, so the grid needs no reset.
    always_ff @(posedge clk) begin
      if (stats_tone_gain_valid && stats_tone_camera == 1'(camera) && !ctrl_all_abort) begin
        next_gain[camera][stats_tone_gain_zone] <= stats_tone_gain;
      end
    end
  end

  // ACTIVE GRID
  gain_t [ZONES-1:0] active_gain_d;

  always_comb begin
    for (int unsigned zone = 0; zone < ZONES; zone++) begin
      active_gain_d[zone] = (use_next == '0) ? GAIN_UNITY : '0;
      for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
        active_gain_d[zone] |= {GAIN_W{use_next[camera]}} & next_gain[camera][zone];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_sof) active_gain <= active_gain_d;
  end

endmodule
