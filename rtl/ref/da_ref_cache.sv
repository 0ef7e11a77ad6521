// Four row slots of reference words, one single-port RAM each.
module da_ref_cache
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,

    // FILL FROM THE READ ENGINE
    input logic       write_valid,
    input slot_t      write_slot,
    input slot_addr_t write_addr,
    input data_t      write_data,

    // COLUMN READS, DATA ONE CYCLE LATER
    input  logic                      read_valid,
    input  slot_t      [REF_ROWS-1:0] read_slot,
    input  slot_addr_t                read_addr,
    output data_t      [REF_ROWS-1:0] read_data
);

  logic  [   SLOTS-1:0] slot_read;
  data_t [   SLOTS-1:0] slot_data;
  slot_t [REF_ROWS-1:0] read_slot_q;

  // SLOT ENABLES
  always_comb begin
    slot_read = '0;
    for (int unsigned row = 0; row < REF_ROWS; row++) begin
      if (read_valid) slot_read[read_slot[row]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) read_slot_q <= read_slot;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    localparam slot_t SLOT_INDEX = slot_t'(slot);

    logic slot_write;

    assign slot_write = write_valid && (write_slot == SLOT_INDEX);

    da_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(SLOT_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (slot_write || slot_read[slot]),
        .we   (slot_write),
        .addr (slot_write ? write_addr : read_addr),
        .wdata(write_data),
        .rdata(slot_data[slot])
    );
  end

  // ROW SELECT
  for (genvar row = 0; row < REF_ROWS; row++) begin : gen_row
    assign read_data[row] = slot_data[read_slot_q[row]];
  end

endmodule
