// Window with the beat count set to ones by a clear, against the original.
module harness (
  input logic         clk,
  input logic         clear,
  input logic [ 51:0] frame_cfg,
  input logic         in_valid,
  input logic [ 46:0] in_beat,
  input logic         out_release,
  input logic         store_out_valid,
  input logic [169:0] store_out_px,
  input logic [  4:0] store_out_row_valid,
  input logic [ 15:0] store_out_side,
  input logic [  8:0] store_out_events
);

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // BOTH COPIES
  // The line store is cut out of both copies and answers both with the same
  // values, which is sound as long as both copies give it the same beats.
  logic         gold_in_ready;
  logic         gate_in_ready;
  logic         gold_out_valid;
  logic         gate_out_valid;
  logic [509:0] gold_out_window;
  logic [509:0] gate_out_window;
  logic [ 13:0] gold_out_info;
  logic [ 13:0] gate_out_info;
  logic         gold_idle;
  logic         gate_idle;
  logic         gold_store_valid;
  logic         gate_store_valid;
  logic [ 33:0] gold_store_px;
  logic [ 33:0] gate_store_px;
  logic [ 15:0] gold_store_side;
  logic [ 15:0] gate_store_side;
  logic [  2:0] gold_store_marks;
  logic [  2:0] gate_store_marks;

  gold u_gold (
    .clk                         (clk),
    .rst_n                       (started),
    .clear                       (clear),
    .frame_cfg                   (frame_cfg),
    .in_valid                    (in_valid),
    .in_ready                    (gold_in_ready),
    .in_beat                     (in_beat),
    .out_release                 (out_release),
    .out_valid                   (gold_out_valid),
    .out_window                  (gold_out_window),
    .out_info                    (gold_out_info),
    .out_events                  (),
    .idle                        (gold_idle),
    .\u_line_store.clk           (),
    .\u_line_store.rst_n         (),
    .\u_line_store.clear         (),
    .\u_line_store.in_valid      (gold_store_valid),
    .\u_line_store.in_px         (gold_store_px),
    .\u_line_store.in_side       (gold_store_side),
    .\u_line_store.in_sof        (gold_store_marks[2]),
    .\u_line_store.in_eol        (gold_store_marks[1]),
    .\u_line_store.in_store      (gold_store_marks[0]),
    .\u_line_store.out_valid     (store_out_valid),
    .\u_line_store.out_px        (store_out_px),
    .\u_line_store.out_row_valid (store_out_row_valid),
    .\u_line_store.out_side      (store_out_side),
    .\u_line_store.out_events    (store_out_events)
  );

  gate u_gate (
    .clk                         (clk),
    .rst_n                       (started),
    .clear                       (clear),
    .frame_cfg                   (frame_cfg),
    .in_valid                    (in_valid),
    .in_ready                    (gate_in_ready),
    .in_beat                     (in_beat),
    .out_release                 (out_release),
    .out_valid                   (gate_out_valid),
    .out_window                  (gate_out_window),
    .out_info                    (gate_out_info),
    .out_events                  (),
    .idle                        (gate_idle),
    .\u_line_store.clk           (),
    .\u_line_store.rst_n         (),
    .\u_line_store.clear         (),
    .\u_line_store.in_valid      (gate_store_valid),
    .\u_line_store.in_px         (gate_store_px),
    .\u_line_store.in_side       (gate_store_side),
    .\u_line_store.in_sof        (gate_store_marks[2]),
    .\u_line_store.in_eol        (gate_store_marks[1]),
    .\u_line_store.in_store      (gate_store_marks[0]),
    .\u_line_store.out_valid     (store_out_valid),
    .\u_line_store.out_px        (store_out_px),
    .\u_line_store.out_row_valid (store_out_row_valid),
    .\u_line_store.out_side      (store_out_side),
    .\u_line_store.out_events    (store_out_events)
  );

  // Payloads are compared only while they are valid.
  always_comb begin
    if (started) begin
      assert (gold_in_ready == gate_in_ready);
      assert (gold_out_valid == gate_out_valid);
      assert (gold_idle == gate_idle);
      assert (gold_store_valid == gate_store_valid);
      assert (!gold_out_valid || (gold_out_window == gate_out_window
                                  && gold_out_info == gate_out_info));
      assert (!gold_store_valid || (gold_store_px == gate_store_px
                                    && gold_store_side == gate_store_side
                                    && gold_store_marks == gate_store_marks));
    end
  end

endmodule
