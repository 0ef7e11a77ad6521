// Types shared by the output writer's submodules.
package da_out_pkg;

  localparam int unsigned YUV_W = 10;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned SAMPLES_PER_WORD = 8;
  localparam int unsigned ITEMS_PER_WORD = 4;  // Y and UV items of two samples
  localparam int unsigned BURST_LEN_W = 4;  // awlen of up to 16 beats
  localparam int unsigned MAX_OUTSTANDING = 16;

  typedef logic [YUV_W-1:0] yuv_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [2:0][2:0][15:0] coef_t;  // [Y, U, V][R, G, B], s2.13

  // Two samples of one beat: Y of both pixels, or the (U, V) pair.
  typedef yuv_t [1:0] item_t;

  // Eight samples of one 16-byte write beat, sample 0 at the lowest address.
  typedef struct packed {yuv_t [SAMPLES_PER_WORD-1:0] sample;} word_t;

  typedef struct packed {
    addr_t                  addr;
    logic [BURST_LEN_W-1:0] len;         // beats minus one
    da_pkg::row_t           line;        // line reported with a write fault
    logic                   frame_last;  // last burst of its plane in the frame
  } burst_t;

  typedef enum logic [1:0] {
    PLANE_Y  = 2'd0,
    PLANE_UV = 2'd1,
    PLANE_IR = 2'd2
  } plane_e;

  localparam int unsigned PLANES = 3;

  // PLANE SIGNATURES
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY_REFLECTED = 32'hEDB88320;  // IEEE 802.3
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;

  typedef logic [CRC_W-1:0] crc_t;

endpackage
