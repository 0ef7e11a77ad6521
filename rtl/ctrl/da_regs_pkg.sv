// Register map, reset values and table defaults of the register file.
package da_regs_pkg;

  import da_pkg::*;

  // ADDRESS MAP
  // Camera c's window sits at c * 0x10000; global registers sit in camera 0's window only.
  localparam int unsigned APB_ADDR_W = 17;
  localparam int unsigned WINDOW_ADDR_W = 16;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [WINDOW_ADDR_W-1:0] window_addr_t;  // offset within a camera window

  localparam window_addr_t ADDR_ID = 16'h0000;
  localparam window_addr_t ADDR_CTRL = 16'h0004;
  localparam window_addr_t ADDR_STATUS = 16'h0008;
  localparam window_addr_t ADDR_IRQ_ENABLE = 16'h000C;
  localparam window_addr_t ADDR_ERR_STATUS = 16'h0010;
  localparam window_addr_t ADDR_ERR_CAUSE = 16'h0014;
  localparam window_addr_t ADDR_ERR_FRAME = 16'h0018;
  localparam window_addr_t ADDR_ERR_LINE = 16'h001C;
  localparam window_addr_t ADDR_WATCHDOG = 16'h0020;
  localparam window_addr_t ADDR_ABORT_LIMIT = 16'h0024;
  localparam window_addr_t ADDR_BUS_TIMEOUT = 16'h0028;
  localparam window_addr_t ADDR_RESULT_FRAME = 16'h002C;
  localparam window_addr_t ADDR_CRC_Y = 16'h0030;
  localparam window_addr_t ADDR_CRC_UV = 16'h0034;
  localparam window_addr_t ADDR_CRC_IR = 16'h0038;
  localparam window_addr_t ADDR_COUNTER_BASE = 16'h0040;
  localparam window_addr_t ADDR_SCRUB_COUNTER_BASE = 16'h00B0;
  localparam window_addr_t ADDR_LSC_BASE = 16'h8000;
  localparam window_addr_t ADDR_GHOST_BASE = 16'hA000;
  localparam window_addr_t ADDR_SDN_BASE = 16'hA100;
  localparam window_addr_t ADDR_TONE_BASE = 16'hA200;
  localparam window_addr_t ADDR_NOISE_BASE = 16'hA400;
  localparam window_addr_t ADDR_IR_BASE = 16'hA600;
  localparam window_addr_t ADDR_HIST_BASE = 16'hB000;
  localparam window_addr_t ADDR_ZONES_BASE = 16'hC000;

  localparam logic [31:0] WATCHDOG_RESET = 32'h0200_0000;
  localparam logic [31:0] ABORT_LIMIT_RESET = 32'h0001_0000;
  localparam timeout_t BUS_TIMEOUT_RESET = timeout_t'(4096);

  localparam logic [31:0] ID_VALUE = 32'hDA15_0002;

  // CONTROL AND STATUS FIELDS
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_COMMIT_BIT = 1;

  // Camera 1's window shows busy, results_valid and scrubbing alone.
  typedef struct packed {
    logic [22:0] reserved;
    logic scrubbing;
    logic results_valid;
    logic bus_hang;
    logic [1:0] in_flight;
    logic aborting;
    logic init_done;
    logic busy;
    logic idle;
  } status_reg_t;

  // REST SCRUB CAUSES
  localparam int unsigned CAUSE_SCRUB_READ_BIT = 19;
  localparam int unsigned CAUSE_SCRUB_WRITE_BIT = 20;

  // Causes 21 up do not exist, so their bits are never stored.
  localparam logic [CAUSES-1:0] CAUSE_MASK = 32'h001F_FFFF;
  localparam logic [CAUSES-1:0] IRQ_ENABLE_RESET = 32'h0000_1FFF;

  // EVENT COUNTERS
  typedef enum int unsigned {
    CNT_FRAME_START = 0,
    CNT_FRAME_DONE = 1,
    CNT_FRAME_ABORT = 2,
    CNT_ALIGN_CORRECTED = 3,
    CNT_ALIGN_UNCORRECTABLE = 4,
    CNT_FE_CORRECTED = 5,
    CNT_FE_UNCORRECTABLE = 6,
    CNT_DPC_REPLACED = 7,
    CNT_TABLE_CORRECTED = 8,
    CNT_GHOST = 9,
    CNT_SDN_CORRECTED = 10,
    CNT_SDN_CONCEALED = 11,
    CNT_SDN_INVALID = 12,
    CNT_DMS_CORRECTED = 13,
    CNT_DMS_CONCEALED = 14,
    CNT_DMS_INVALID = 15,
    CNT_CHROMA_CORRECTED = 16,
    CNT_CHROMA_UNCORRECTABLE = 17,
    CNT_BUFFER_CORRECTED = 18,
    CNT_TNR_CORRECTED = 19,
    CNT_TNR_CONCEALED = 20,
    CNT_TNR_INVALID = 21,
    CNT_REF_CORRECTED = 22,
    CNT_REF_FLAGGED = 23,
    CNT_REF_FALLBACK = 24,
    CNT_REF_READ_ERROR = 25,
    CNT_REF_WRITE_ERROR = 26
  } counter_e;

  localparam int unsigned COUNTERS = 27;

  // REST SCRUB COUNTERS
  // One set in each camera window, at counter window indices 28 to 31.
  typedef enum int unsigned {
    CNT_SCRUB_CORRECTED = 0,
    CNT_SCRUB_SWEEPS = 1,
    CNT_SCRUB_READ_ERROR = 2,
    CNT_SCRUB_WRITE_ERROR = 3
  } scrub_counter_e;

  localparam int unsigned SCRUB_COUNTERS = 4;
  localparam int unsigned COUNTER_WORDS = 32;  // counter window, both sets and the gap at 0x00AC

  typedef logic [31:0] counter_t;

  // SHADOW SET
  localparam cfg_words_t CFG_MASK = {
    32'h8000_FFFF,  // IR_PLANE
    32'h0000_00FF,  // IR_BASE_HI
    32'hFFFF_FFFF,  // IR_BASE_LO
    32'h0000_FFFF,  // CCM_IR_1
    32'hFFFF_FFFF,  // CCM_IR_0
    32'h0000_0F03,  // PATTERN
    32'hFFFF_0FFF,  // MERGE_KNEE2
    32'h0000_0FFF,  // WHITE_3
    32'h0FFF_0FFF,  // BLACK_3_23
    32'h0FFF_0FFF,  // BLACK_3_01
    32'h0000_FFFF,  // MERGE_RATIO3
    32'h0000_0007,  // EXPOSURES
    32'h0000_FFFF,  // STATS_AWB
    32'h0FFF_0FFF,  // LTM_LIMIT
    32'h0000_0FFF,  // LTM_TARGET
    32'h0000_0303,  // TONE_GRID
    32'h0000_FF00,  // REF_STRIDE
    32'h0000_00FF,  // REF_BASE_1_HI
    32'hFFFF_FF00,  // REF_BASE_1_LO
    32'h0000_00FF,  // REF_BASE_0_HI
    32'hFFFF_FF00,  // REF_BASE_0_LO
    32'hFFFF_FFFF,  // TNR_RAMP
    32'h0000_0701,  // TNR_CTRL
    32'hFFFF_FFFF,  // STRIDE
    32'h0000_00FF,  // UV_BASE_HI
    32'hFFFF_FFFF,  // UV_BASE_LO
    32'h0000_00FF,  // Y_BASE_HI
    32'hFFFF_FFFF,  // Y_BASE_LO
    32'h0000_03FF,  // YUV_OFF_1
    32'h03FF_03FF,  // YUV_OFF_0
    32'h0000_FFFF,  // YUV_4
    32'hFFFF_FFFF,  // YUV_3
    32'hFFFF_FFFF,  // YUV_2
    32'hFFFF_FFFF,  // YUV_1
    32'hFFFF_FFFF,  // YUV_0
    32'h0000_0003,  // TONE_CTRL
    32'h0000_FFFF,  // CCM_OFF_1
    32'hFFFF_FFFF,  // CCM_OFF_0
    32'h0000_FFFF,  // CCM_4
    32'hFFFF_FFFF,  // CCM_3
    32'hFFFF_FFFF,  // CCM_2
    32'hFFFF_FFFF,  // CCM_1
    32'hFFFF_FFFF,  // CCM_0
    32'h0000_0001,  // SDN_CTRL
    32'h0000_0001,  // MERGE_CTRL
    32'hFFFF_0FFF,  // MERGE_KNEE1
    32'hFFFF_0FFF,  // MERGE_KNEE0
    32'hFFFF_FFFF,  // MERGE_RATIO
    32'h8000_0707,  // LSC
    32'h8000_0FFF,  // DPC
    32'h0000_0FFF,  // WHITE_2
    32'h0FFF_0FFF,  // WHITE_01
    32'h0FFF_0FFF,  // BLACK_2_23
    32'h0FFF_0FFF,  // BLACK_2_01
    32'h0FFF_0FFF,  // BLACK_1_23
    32'h0FFF_0FFF,  // BLACK_1_01
    32'h0FFF_0FFF,  // BLACK_0_23
    32'h0FFF_0FFF,  // BLACK_0_01
    32'h0000_FFFF,  // GAP_LIMIT
    32'h1F03_1F1F,  // STAGGER
    32'h0FFF_0FFF  // FRAME_SIZE
  };

  localparam cfg_words_t CFG_RESET = {
    32'h0000_0F00,  // IR_PLANE
    32'h0000_0000,  // IR_BASE_HI
    32'h0000_0000,  // IR_BASE_LO
    32'h0000_0000,  // CCM_IR_1
    32'h0000_0000,  // CCM_IR_0
    32'h0000_0000,  // PATTERN
    32'h0000_0FFF,  // MERGE_KNEE2
    32'h0000_0FFF,  // WHITE_3
    32'h0000_0000,  // BLACK_3_23
    32'h0000_0000,  // BLACK_3_01
    32'h0000_0100,  // MERGE_RATIO3
    32'h0000_0003,  // EXPOSURES
    32'h0000_FFFF,  // STATS_AWB
    32'h0400_0040,  // LTM_LIMIT
    32'h0000_02E1,  // LTM_TARGET
    32'h0000_0303,  // TONE_GRID
    32'h0000_3C00,  // REF_STRIDE
    32'h0000_0000,  // REF_BASE_1_HI
    32'h0000_0000,  // REF_BASE_1_LO
    32'h0000_0000,  // REF_BASE_0_HI
    32'h0000_0000,  // REF_BASE_0_LO
    32'h0800_0020,  // TNR_RAMP
    32'h0000_0400,  // TNR_CTRL
    32'h1E00_1E00,  // STRIDE
    32'h0000_0000,  // UV_BASE_HI
    32'h0000_0000,  // UV_BASE_LO
    32'h0000_0000,  // Y_BASE_HI
    32'h0000_0000,  // Y_BASE_LO
    32'h0000_0200,  // YUV_OFF_1
    32'h0200_0000,  // YUV_OFF_0
    32'h0000_FE88,  // YUV_4
    32'hF178_1000,  // YUV_3
    32'h1000_F3AB,  // YUV_2
    32'hFC55_024F,  // YUV_1
    32'h16E3_06CE,  // YUV_0
    32'h0000_0000,  // TONE_CTRL
    32'h0000_0000,  // CCM_OFF_1
    32'h0000_0000,  // CCM_OFF_0
    32'h0000_1000,  // CCM_4
    32'h0000_0000,  // CCM_3
    32'h0000_1000,  // CCM_2
    32'h0000_0000,  // CCM_1
    32'h0000_1000,  // CCM_0
    32'h0000_0000,  // SDN_CTRL
    32'h0000_0000,  // MERGE_CTRL
    32'h0000_0FFF,  // MERGE_KNEE1
    32'h0000_0FFF,  // MERGE_KNEE0
    32'h0100_0100,  // MERGE_RATIO
    32'h0000_0000,  // LSC
    32'h0000_0000,  // DPC
    32'h0000_0FFF,  // WHITE_2
    32'h0FFF_0FFF,  // WHITE_01
    32'h0000_0000,  // BLACK_2_23
    32'h0000_0000,  // BLACK_2_01
    32'h0000_0000,  // BLACK_1_23
    32'h0000_0000,  // BLACK_1_01
    32'h0000_0000,  // BLACK_0_23
    32'h0000_0000,  // BLACK_0_01
    32'h0000_0000,  // GAP_LIMIT
    32'h0000_0000,  // STAGGER
    32'h0870_0F00  // FRAME_SIZE
  };

  // TABLE WINDOWS
  localparam logic [31:0] LSC_ENTRY_MASK = (32'd1 << LSC_GAIN_W) - 1;

  // FLOP TABLE DEFAULTS
  // verilog_format: off
  // Ghost thresholds of the merge chapter, in quarter linear units.
  localparam int unsigned GHOST_NODES[GHOST_ENTRIES] = '{
      48,   48,   48,   48,   48,   48,   48,   48,
      48,   48,   48,   49,   49,   51,   54,   59,
      68,   83,  107,  144,  198,  276,  387,  545,
     769, 1087, 1537, 2173, 3072, 4345, 6144, 8689
  };

  // Strength 0 everywhere, as the spatial-denoise chapter sets it.
  localparam int unsigned SDN_NODES[SDN_ENTRIES] = '{default: 0};

  // The tone chapter's default curve, round(4095 * (s / 127)^0.75).
  localparam int unsigned TONE_NODES[TONE_ENTRIES] = '{
       0,  108,  182,  247,  306,  362,  415,  466,
     515,  562,  609,  654,  698,  741,  783,  825,
     866,  906,  946,  985, 1024, 1062, 1100, 1137,
    1174, 1210, 1246, 1282, 1318, 1353, 1388, 1422,
    1456, 1490, 1524, 1558, 1591, 1624, 1657, 1689,
    1722, 1754, 1786, 1818, 1849, 1881, 1912, 1943,
    1974, 2005, 2035, 2066, 2096, 2126, 2156, 2186,
    2216, 2245, 2275, 2304, 2334, 2363, 2392, 2421,
    2449, 2478, 2506, 2535, 2563, 2591, 2620, 2648,
    2675, 2703, 2731, 2759, 2786, 2814, 2841, 2868,
    2895, 2923, 2950, 2977, 3003, 3030, 3057, 3083,
    3110, 3136, 3163, 3189, 3215, 3242, 3268, 3294,
    3320, 3346, 3371, 3397, 3423, 3449, 3474, 3500,
    3525, 3551, 3576, 3601, 3626, 3651, 3677, 3702,
    3727, 3752, 3776, 3801, 3826, 3851, 3875, 3900,
    3925, 3949, 3973, 3998, 4022, 4047, 4071, 4095
  };

  // Reciprocal noise sigma, round(16384 / sqrt(16 + 2^(k - 6))).
  localparam int unsigned NOISE_NODES[NOISE_ENTRIES] = '{
    4094, 4092, 4088, 4080, 4064, 4033, 3974, 3862,
    3664, 3344, 2896, 2365, 1832, 1365,  993,  713,
     508,  361,  256,  181,  128,   90,   64,   45,
      32,   23,   16,   11,    8,    6,    4,    3
  };
  // verilog_format: on

  function automatic ghost_lut_t ghost_default();
    ghost_lut_t lut;
    for (int unsigned entry = 0; entry < GHOST_ENTRIES; entry++) begin
      lut[entry] = GHOST_W'(GHOST_NODES[entry]);
    end
    return lut;
  endfunction

  function automatic sdn_lut_t sdn_default();
    sdn_lut_t lut;
    for (int unsigned entry = 0; entry < SDN_ENTRIES; entry++) begin
      lut[entry] = SDN_W'(SDN_NODES[entry]);
    end
    return lut;
  endfunction

  function automatic tone_lut_t tone_default();
    tone_lut_t lut;
    for (int unsigned entry = 0; entry < TONE_ENTRIES; entry++) begin
      lut[entry] = TONE_W'(TONE_NODES[entry]);
    end
    return lut;
  endfunction

  function automatic noise_lut_t noise_default();
    noise_lut_t lut;
    for (int unsigned entry = 0; entry < NOISE_ENTRIES; entry++) begin
      lut[entry] = NOISE_W'(NOISE_NODES[entry]);
    end
    return lut;
  endfunction

  localparam ghost_lut_t GHOST_DEFAULT = ghost_default();
  localparam sdn_lut_t SDN_DEFAULT = sdn_default();
  localparam tone_lut_t TONE_DEFAULT = tone_default();
  localparam noise_lut_t NOISE_DEFAULT = noise_default();

endpackage
