// Flop tables of both cameras with their written bits and the window read port.
module da_regs_tables
  import da_pkg::*;
  import da_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER ACCESS
    input logic [CAMERAS-1:0][TABLES-1:0] regs_tables_write,
    input logic [CAMERAS-1:0][TABLES-1:0] regs_tables_shadow_bank,
    input logic [CAMERAS-1:0] regs_tables_take,  // start takes the commit
    input logic [$clog2(TONE_ENTRIES)-1:0] regs_tables_index,  // entry, up to the largest table
    input logic [GHOST_W-1:0] regs_tables_data,
    input table_e regs_tables_read_table,
    output logic [CAMERAS-1:0][GHOST_W-1:0] tables_regs_read_data,
    output logic [CAMERAS-1:0][TABLES-1:0] regs_ctrl_written,

    // UNITS
    output ghost_lut_t [TABLE_BANKS-1:0] regs_merge_ghost,
    output sdn_lut_t   [TABLE_BANKS-1:0] regs_sdn_lut,
    output tone_lut_t  [TABLE_BANKS-1:0] regs_tone_lut,
    output noise_lut_t [TABLE_BANKS-1:0] regs_tnr_noise,
    output tone_lut_t  [TABLE_BANKS-1:0] regs_tone_ir_lut
);

  localparam int unsigned GHOST_INDEX_W = $clog2(GHOST_ENTRIES);
  localparam int unsigned SDN_INDEX_W = $clog2(SDN_ENTRIES);
  localparam int unsigned TONE_INDEX_W = $clog2(TONE_ENTRIES);
  localparam int unsigned NOISE_INDEX_W = $clog2(NOISE_ENTRIES);
  localparam int unsigned IR_INDEX_W = $clog2(IR_CURVE_ENTRIES);

  logic [GHOST_INDEX_W-1:0] ghost_index;
  logic [SDN_INDEX_W-1:0] sdn_index;
  logic [TONE_INDEX_W-1:0] tone_index;
  logic [NOISE_INDEX_W-1:0] noise_index;
  logic [IR_INDEX_W-1:0] ir_index;

  assign ghost_index = regs_tables_index[0+:GHOST_INDEX_W];
  assign sdn_index = regs_tables_index[0+:SDN_INDEX_W];
  assign tone_index = regs_tables_index[0+:TONE_INDEX_W];
  assign noise_index = regs_tables_index[0+:NOISE_INDEX_W];
  assign ir_index = regs_tables_index[0+:IR_INDEX_W];

  // WRITTEN BITS
  logic [CAMERAS-1:0][TABLES-1:0] written_q;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[camera] <= '0;
      end else if (regs_tables_take[camera] || regs_tables_write[camera] != '0) begin
        written_q[camera] <= (regs_tables_take[camera] ? '0 : written_q[camera]) |
            regs_tables_write[camera];
      end
    end
  end

  assign regs_ctrl_written = written_q;

  // TABLES
  // Camera c owns physical banks 2 * c and 2 * c + 1 of every table.
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_table
    logic [GHOST_W-1:0] ghost_read;
    logic [  SDN_W-1:0] sdn_read;
    logic [ TONE_W-1:0] tone_read;
    logic [NOISE_W-1:0] noise_read;
    logic [ TONE_W-1:0] ir_read;

    da_regs_table #(
        .ENTRIES (GHOST_ENTRIES),
        .WIDTH   (GHOST_W),
        .DEFAULTS(GHOST_DEFAULT)
    ) u_ghost (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(regs_tables_write[camera][TBL_GHOST]),
        .write_bank  (regs_tables_shadow_bank[camera][TBL_GHOST]),
        .write_index (ghost_index),
        .write_data  (regs_tables_data[GHOST_W-1:0]),
        .read_bank   (regs_tables_shadow_bank[camera][TBL_GHOST]),
        .read_index  (ghost_index),
        .read_data   (ghost_read),
        .table_banks (regs_merge_ghost[2*camera+:2])
    );

    da_regs_table #(
        .ENTRIES (SDN_ENTRIES),
        .WIDTH   (SDN_W),
        .DEFAULTS(SDN_DEFAULT)
    ) u_sdn (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(regs_tables_write[camera][TBL_SDN]),
        .write_bank  (regs_tables_shadow_bank[camera][TBL_SDN]),
        .write_index (sdn_index),
        .write_data  (regs_tables_data[SDN_W-1:0]),
        .read_bank   (regs_tables_shadow_bank[camera][TBL_SDN]),
        .read_index  (sdn_index),
        .read_data   (sdn_read),
        .table_banks (regs_sdn_lut[2*camera+:2])
    );

    da_regs_table #(
        .ENTRIES (TONE_ENTRIES),
        .WIDTH   (TONE_W),
        .DEFAULTS(TONE_DEFAULT)
    ) u_tone (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(regs_tables_write[camera][TBL_TONE]),
        .write_bank  (regs_tables_shadow_bank[camera][TBL_TONE]),
        .write_index (tone_index),
        .write_data  (regs_tables_data[TONE_W-1:0]),
        .read_bank   (regs_tables_shadow_bank[camera][TBL_TONE]),
        .read_index  (tone_index),
        .read_data   (tone_read),
        .table_banks (regs_tone_lut[2*camera+:2])
    );

    da_regs_table #(
        .ENTRIES (NOISE_ENTRIES),
        .WIDTH   (NOISE_W),
        .DEFAULTS(NOISE_DEFAULT)
    ) u_noise (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(regs_tables_write[camera][TBL_NOISE]),
        .write_bank  (regs_tables_shadow_bank[camera][TBL_NOISE]),
        .write_index (noise_index),
        .write_data  (regs_tables_data[NOISE_W-1:0]),
        .read_bank   (regs_tables_shadow_bank[camera][TBL_NOISE]),
        .read_index  (noise_index),
        .read_data   (noise_read),
        .table_banks (regs_tnr_noise[2*camera+:2])
    );

    // The IR curve resets to the tone default.
    da_regs_table #(
        .ENTRIES (IR_CURVE_ENTRIES),
        .WIDTH   (TONE_W),
        .DEFAULTS(TONE_DEFAULT)
    ) u_ir (
        .clk         (clk),
        .rst_n       (rst_n),
        .write_enable(regs_tables_write[camera][TBL_IR]),
        .write_bank  (regs_tables_shadow_bank[camera][TBL_IR]),
        .write_index (ir_index),
        .write_data  (regs_tables_data[TONE_W-1:0]),
        .read_bank   (regs_tables_shadow_bank[camera][TBL_IR]),
        .read_index  (ir_index),
        .read_data   (ir_read),
        .table_banks (regs_tone_ir_lut[2*camera+:2])
    );

    // READ SELECT
    always_comb begin
      tables_regs_read_data[camera] = GHOST_W'(tone_read);
      if (regs_tables_read_table == TBL_GHOST) tables_regs_read_data[camera] = ghost_read;
      if (regs_tables_read_table == TBL_SDN) tables_regs_read_data[camera] = GHOST_W'(sdn_read);
      if (regs_tables_read_table == TBL_NOISE) tables_regs_read_data[camera] = noise_read;
      if (regs_tables_read_table == TBL_IR) tables_regs_read_data[camera] = GHOST_W'(ir_read);
    end
  end

endmodule
