// Single-port RAM on ASAP7 macros, or on flops up to 4,096 bits.
module da_ram_sp #(
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned DEPTH      = 1024,
    parameter bit          WHOLE_WORD = 1'b0   // every word in one macro, no column split
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO CATALOGUE
  // Only macros that the platform ships with a Verilog model are offered, so that elaboration and
  // equivalence checks can read every macro in use.
  typedef enum int unsigned {
    MACRO_2048X39 = 0,
    MACRO_256X256 = 1,
    MACRO_256X32  = 2,
    MACRO_256X34  = 3,
    MACRO_64X21   = 4
  } macro_e;

  localparam int unsigned MACROS = 5;
  typedef longint unsigned area_t;  // nm squared

  localparam area_t HALO_NM = 2000;  // placement halo on every side

  function automatic int unsigned macro_width(input macro_e kind);
    case (kind)
      MACRO_2048X39: return 39;
      MACRO_256X256: return 256;
      MACRO_256X32:  return 32;
      MACRO_256X34:  return 34;
      MACRO_64X21:   return 21;
      default:       return 0;
    endcase
  endfunction

  function automatic int unsigned macro_depth(input macro_e kind);
    case (kind)
      MACRO_2048X39:                             return 2048;
      MACRO_256X256, MACRO_256X32, MACRO_256X34: return 256;
      MACRO_64X21:                               return 64;
      default:                                   return 1;
    endcase
  endfunction

  // Footprint from the LEF sizes, halo included.
  function automatic area_t macro_area(input macro_e kind);
    area_t size_x;
    area_t size_y;
    case (kind)
      MACRO_2048X39: begin
        size_x = 20330;
        size_y = 166600;
      end
      MACRO_256X256: begin
        size_x = 33250;
        size_y = 84000;
      end
      MACRO_256X32: begin
        size_x = 8360;
        size_y = 42000;
      end
      MACRO_256X34: begin
        size_x = 8930;
        size_y = 42000;
      end
      MACRO_64X21: begin
        size_x = 5510;
        size_y = 11200;
      end
      default: begin
        size_x = 0;
        size_y = 0;
      end
    endcase
    return (size_x + 2 * HALO_NM) * (size_y + 2 * HALO_NM);
  endfunction

  function automatic area_t tiling_area(input macro_e kind);
    int unsigned columns;
    int unsigned rows;
    columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    return area_t'(columns * rows) * macro_area(kind);
  endfunction

  function automatic bit macro_allowed(input macro_e kind);
    return !WHOLE_WORD || macro_width(kind) >= WIDTH;
  endfunction

  // The allowed tiling with the smallest footprint wins.
  function automatic macro_e best_macro();
    macro_e best;
    best = MACRO_2048X39;
    for (int unsigned index = 1; index < MACROS; index++) begin
      if (macro_allowed(
              macro_e'(index)
          ) && (!macro_allowed(
              best
          ) || tiling_area(
              macro_e'(index)
          ) < tiling_area(
              best
          ))) begin
        best = macro_e'(index);
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : gen_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] cells[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) cells[addr] <= wdata;
      if (en && !we) rdata <= cells[addr];
    end

  end else begin : gen_macros

    localparam macro_e KIND = best_macro();

    if (!macro_allowed(KIND)) begin : gen_no_macro
      $error("da_ram_sp: no macro holds a whole word of %0d bits", WIDTH);
    end

    localparam int unsigned MACRO_W = macro_width(KIND);
    localparam int unsigned MACRO_D = macro_depth(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_D);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $unsigned($clog2(ROWS)) : 32'd1;
    localparam int unsigned ROW_SLOTS = 1 << ROW_SEL_W;
    localparam int unsigned TILED_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0]              macro_addr;
    logic [     TILED_W-1:0]              tiled_wdata;
    logic [   ROW_SLOTS-1:0][TILED_W-1:0] row_rdata;
    logic [   ROW_SEL_W-1:0]              row_select;
    logic [   ROW_SEL_W-1:0]              row_read;

    // ADDRESS SPLIT
    if (ADDR_W > MACRO_ADDR_W) begin : gen_row_select
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row_select = ROW_SEL_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : gen_single_row
      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = addr;
      end

      assign row_select = '0;
    end

    always_comb begin
      tiled_wdata = '0;
      tiled_wdata[WIDTH-1:0] = wdata;
    end

    // Read data stays selected by the row of the last read.
    always_ff @(posedge clk) begin
      if (en && !we) row_read <= row_select;
    end

    assign rdata = row_rdata[row_read][WIDTH-1:0];

    // MACRO TILES
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : gen_unused_row
      assign row_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      localparam logic [ROW_SEL_W-1:0] ROW_INDEX = ROW_SEL_W'($unsigned(row));

      logic row_enable;

      assign row_enable = en && (row_select == ROW_INDEX);

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_W-1:0] macro_wdata;
        logic [MACRO_W-1:0] macro_rdata;

        assign macro_wdata = tiled_wdata[column*MACRO_W+:MACRO_W];
        assign row_rdata[row][column*MACRO_W+:MACRO_W] = macro_rdata;

        case (KIND)
          MACRO_2048X39: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          MACRO_256X256: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          MACRO_256X32: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          MACRO_256X34: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end

  end

endmodule
