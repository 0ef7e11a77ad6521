// Double-banked table in flops, reset to its defaults in both banks.
module da_regs_table #(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned WIDTH = 16,
    parameter logic [ENTRIES-1:0][WIDTH-1:0] DEFAULTS = '0,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       write_enable,
    input  logic                                       write_bank,
    input  logic [INDEX_W-1:0]                         write_index,
    input  logic [  WIDTH-1:0]                         write_data,
    input  logic                                       read_bank,
    input  logic [INDEX_W-1:0]                         read_index,
    output logic [  WIDTH-1:0]                         read_data,
    output logic [        1:0][ENTRIES-1:0][WIDTH-1:0] table_banks
);

  logic [1:0][ENTRIES-1:0] entry_write;

  // STORAGE
  assign entry_write[0] = ENTRIES'(write_enable && !write_bank) << write_index;
  assign entry_write[1] = ENTRIES'(write_enable && write_bank) << write_index;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          table_banks[bank][entry] <= DEFAULTS[entry];
        end else if (entry_write[bank][entry]) begin
          table_banks[bank][entry] <= write_data;
        end
      end
    end
  end

  // READ PORT
  assign read_data = table_banks[read_bank][read_index];

endmodule
