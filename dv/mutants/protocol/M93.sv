// Stream checker with the mode copy reset to four exposures, against the original.
module harness (
  input logic        clk,
  input logic [31:0] s_axis_tdata,
  input logic [ 3:0] s_axis_tuser,
  input logic        s_axis_tlast,
  input logic        s_axis_tvalid,
  input logic [65:0] regs_all_frame,
  input logic [61:0] regs_align_cfg,
  input logic        ctrl_align_ctx,
  input logic        ctrl_align_enable,
  input logic        ctrl_align_hold_start,
  input logic        ctrl_all_abort,
  input logic        pool_check_reserved,
  input logic        pool_check_settled,
  input logic [ 3:0] pool_check_lines,
  input logic        read_check_room
);

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // BOTH COPIES
  // No input is constrained. The copy of the mode is loaded two cycles after every
  // accepted frame start, before the first line can end or its successor be looked up.
  logic        gold_tready;
  logic        gate_tready;
  logic        gold_start;
  logic        gate_start;
  logic        gold_camera;
  logic        gate_camera;
  logic        gold_accept;
  logic        gate_accept;
  logic [20:0] gold_fault;
  logic [20:0] gate_fault;
  logic        gold_read_camera;
  logic        gate_read_camera;
  logic [39:0] gold_write;
  logic [39:0] gate_write;

  gold u_gold (
    .clk                    (clk),
    .rst_n                  (started),
    .s_axis_tdata           (s_axis_tdata),
    .s_axis_tuser           (s_axis_tuser),
    .s_axis_tlast           (s_axis_tlast),
    .s_axis_tvalid          (s_axis_tvalid),
    .s_axis_tready          (gold_tready),
    .regs_all_frame         (regs_all_frame),
    .regs_align_cfg         (regs_align_cfg),
    .ctrl_align_ctx         (ctrl_align_ctx),
    .ctrl_align_enable      (ctrl_align_enable),
    .ctrl_align_hold_start  (ctrl_align_hold_start),
    .ctrl_all_abort         (ctrl_all_abort),
    .align_ctrl_frame_start (gold_start),
    .align_ctrl_frame_camera(gold_camera),
    .align_ctrl_frame_accept(gold_accept),
    .align_ctrl_fault       (gold_fault),
    .check_read_camera      (gold_read_camera),
    .pool_check_reserved    (pool_check_reserved),
    .pool_check_settled     (pool_check_settled),
    .pool_check_lines       (pool_check_lines),
    .read_check_room        (read_check_room),
    .check_pool_write       (gold_write)
  );

  gate u_gate (
    .clk                    (clk),
    .rst_n                  (started),
    .s_axis_tdata           (s_axis_tdata),
    .s_axis_tuser           (s_axis_tuser),
    .s_axis_tlast           (s_axis_tlast),
    .s_axis_tvalid          (s_axis_tvalid),
    .s_axis_tready          (gate_tready),
    .regs_all_frame         (regs_all_frame),
    .regs_align_cfg         (regs_align_cfg),
    .ctrl_align_ctx         (ctrl_align_ctx),
    .ctrl_align_enable      (ctrl_align_enable),
    .ctrl_align_hold_start  (ctrl_align_hold_start),
    .ctrl_all_abort         (ctrl_all_abort),
    .align_ctrl_frame_start (gate_start),
    .align_ctrl_frame_camera(gate_camera),
    .align_ctrl_frame_accept(gate_accept),
    .align_ctrl_fault       (gate_fault),
    .check_read_camera      (gate_read_camera),
    .pool_check_reserved    (pool_check_reserved),
    .pool_check_settled     (pool_check_settled),
    .pool_check_lines       (pool_check_lines),
    .read_check_room        (read_check_room),
    .check_pool_write       (gate_write)
  );

  // All outputs go into one assertion. With one assertion per output, PDR had not
  // finished after 20 minutes, and with one it converges in three to six.
  always_comb begin
    if (started) begin
      assert ({gold_tready, gold_start, gold_camera, gold_accept, gold_fault, gold_read_camera,
               gold_write} ==
              {gate_tready, gate_start, gate_camera, gate_accept, gate_fault, gate_read_camera,
               gate_write});
    end
  end

endmodule
