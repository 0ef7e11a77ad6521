// Assertions bound into the RAW front end.
module da_fe_checker
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_all_abort,
    input logic       fe_ctrl_idle,
    input logic       lsc_regs_init_done,
    input table_req_t regs_lsc_req,
    input table_rsp_t lsc_regs_rsp,
    input logic       align_fe_valid,
    input logic       fe_align_ready,
    input logic       fe_merge_valid,
    input logic       merge_fe_ready,

    // EXPOSURE 3 LANE
    input logic                    frame_four,
    input logic   [STORE_ROWS-1:0] shortest_ram_en,
    input logic                    output_valid_s8,
    input logic                    output_four_s8,
    input fe_px_t [     LANES-1:0] output_shortest_s9,

    // LSC TABLE SCRUBBER
    input logic            table_fetch_read,
    input logic            table_regs_ram,
    input logic            table_regs_write,
    input logic            table_regs_odd,
    input lsc_addr_t       table_regs_addr,
    input logic            table_scrub_read,
    input lsc_addr_t       table_scrub_addr,
    input logic            table_scrub_write,
    input logic            table_scrub_even,
    input logic            table_scrub_odd,
    input lsc_addr_t       table_write_addr,
    input logic            table_scrub_push,
    input logic      [2:0] table_queue_count,
    input logic      [2:0] table_in_flight,

    // LSC ROW-PAIR FETCH
    input logic       lsc_row_start,
    input logic       lsc_row_ready,
    input logic [2:0] lsc_rows_ready,
    input logic [1:0] lsc_slots_free,
    input logic       lsc_fetch_start
);

  localparam int unsigned PAIR_SLOTS = 2;

  localparam int unsigned SCRUB_QUEUE_DEPTH = 4;

  // Last register write of a table word, until the scrubber reads that address again
  logic      guard_valid;
  logic      guard_odd;
  lsc_addr_t guard_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_valid <= 1'b0;
      guard_odd   <= 1'b0;
      guard_addr  <= '0;
    end else if (table_regs_write) begin
      guard_valid <= 1'b1;
      guard_odd   <= table_regs_odd;
      guard_addr  <= table_regs_addr;
    end else if (table_scrub_read && table_scrub_addr == guard_addr) begin
      guard_valid <= 1'b0;
    end
  end

  // NOTHING TAKEN BEFORE INIT OR DURING ABORT
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_align_ready |-> lsc_regs_init_done && !ctrl_all_abort)
  else $error("da_fe: input ready before init or during abort");

  // IDLE AFTER ABORT
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_abort |=> fe_ctrl_idle)
  else $error("da_fe: not idle in the cycle after an abort");

  // TABLE ANSWERS ONLY A HELD REQUEST, FOR ONE CYCLE
  assert property (@(posedge clk) disable iff (!rst_n) lsc_regs_rsp.ready |-> regs_lsc_req.valid)
  else $error("da_fe: table answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) lsc_regs_rsp.ready |=> !lsc_regs_rsp.ready)
  else $error("da_fe: table answer held for two cycles");

  // INPUT HANDSHAKE AS SEEN FROM THE UNIT
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_abort)
    fe_merge_valid && !merge_fe_ready |=> fe_merge_valid)
  else $error("da_fe: output beat withdrawn");

  // SCRUBBER ON FREE RAM CYCLES ONLY
  assert property (@(posedge clk) disable iff (!rst_n)
    table_scrub_read || table_scrub_write |-> !table_fetch_read && !table_regs_ram)
  else $error("da_fe: scrub access in a cycle of the fetch or the register port");

  assert property (@(posedge clk) disable iff (!rst_n) !(table_scrub_read && table_scrub_write))
  else $error("da_fe: scrub read and write-back in one cycle");

  // RETIRE QUEUE NEVER OVERFLOWS
  assert property (@(posedge clk) disable iff (!rst_n) table_in_flight <= 3'(SCRUB_QUEUE_DEPTH))
  else $error("da_fe: more scrub words in flight than the retire queue holds");

  assert property (@(posedge clk) disable iff (!rst_n)
    table_scrub_push |-> table_queue_count < 3'(SCRUB_QUEUE_DEPTH))
  else $error("da_fe: scrub retire queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) table_scrub_write |-> table_queue_count != '0)
  else $error("da_fe: scrub write-back from an empty queue");

  // A scrub write-back never lands on a word written by the register port since its scrub read.
  assert property (@(posedge clk) disable iff (!rst_n)
    table_scrub_write && guard_valid && table_write_addr == guard_addr |->
    !(guard_odd ? table_scrub_odd : table_scrub_even))
  else $error("da_fe: scrub write-back over a newer register write");

  // ROW GAINS ARE FETCHED BEFORE THEIR ROW STARTS
  assert property (@(posedge clk) disable iff (!rst_n) lsc_row_start |-> lsc_row_ready)
  else $error("da_fe: row started before its shading gains were fetched");

  assert property (@(posedge clk) disable iff (!rst_n)
    lsc_slots_free <= 2'(PAIR_SLOTS) && lsc_rows_ready <= 3'(2 * PAIR_SLOTS))
  else $error("da_fe: more fetched rows or free pair slots than the buffers hold");

  assert property (@(posedge clk) disable iff (!rst_n) lsc_fetch_start |-> lsc_slots_free != '0)
  else $error("da_fe: pair fetch started without a free slot");

  // EXPOSURE 3 IDLE IN THREE-EXPOSURE FRAMES
  // A frame start never enables a window RAM, so the mode of the open frame covers every enable.
  assert property (@(posedge clk) disable iff (!rst_n) shortest_ram_en != '0 |-> frame_four)
  else $error("da_fe: exposure 3 window RAM enabled in a three-exposure frame");

  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_abort)
    output_valid_s8 && !output_four_s8 |=> output_shortest_s9 == '0)
  else $error("da_fe: exposure 3 pixel of a three-exposure frame not zero");

  wire unused_inputs = ^{align_fe_valid};

endmodule

bind da_fe da_fe_checker u_fe_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_abort    (ctrl_all_abort),
    .fe_ctrl_idle      (fe_ctrl_idle),
    .lsc_regs_init_done(lsc_regs_init_done),
    .regs_lsc_req      (regs_lsc_req),
    .lsc_regs_rsp      (lsc_regs_rsp),
    .align_fe_valid    (align_fe_valid),
    .fe_align_ready    (fe_align_ready),
    .fe_merge_valid    (fe_merge_valid),
    .merge_fe_ready    (merge_fe_ready),
    .frame_four        (frame_four),
    .shortest_ram_en   (g_store[EXPOSURES-1].u_store.ram_en),
    .output_valid_s8   (valid_s8),
    .output_four_s8    (info_s8.four),
    .output_shortest_s9(beat_s9.px[EXPOSURES-1]),
    .table_fetch_read  (u_lsc.u_table.fetch_table_read),
    .table_regs_ram    (u_lsc.u_table.regs_ram),
    .table_regs_write  (u_lsc.u_table.regs_write),
    .table_regs_odd    (u_lsc.u_table.held_odd),
    .table_regs_addr   (u_lsc.u_table.held_addr),
    .table_scrub_read  (u_lsc.u_table.scrub_read),
    .table_scrub_addr  (u_lsc.u_table.scrub_pos.addr),
    .table_scrub_write (u_lsc.u_table.scrub_write),
    .table_scrub_even  (u_lsc.u_table.even_en),
    .table_scrub_odd   (u_lsc.u_table.odd_en),
    .table_write_addr  (u_lsc.u_table.head.addr),
    .table_scrub_push  (u_lsc.u_table.scrub_push),
    .table_queue_count (u_lsc.u_table.queue_count),
    .table_in_flight   (u_lsc.u_table.scrub_in_flight),
    .lsc_row_start     (u_lsc.fe_lsc_row_start),
    .lsc_row_ready     (u_lsc.lsc_fe_row_ready),
    .lsc_rows_ready    (u_lsc.rows_ready),
    .lsc_slots_free    (u_lsc.slots_free),
    .lsc_fetch_start   (u_lsc.fetch_start)
);
