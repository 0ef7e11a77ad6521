// Reference of the output writer, written from the output chapter.
package tb_out_ref;

  import da_pkg::*;

  typedef longint unsigned addr_t;

  // Expected bytes of one frame, by address.
  class frame_image;
    byte unsigned bytes[addr_t];
    addr_t y_base;
    addr_t uv_base;
    addr_t ir_base;
    int unsigned y_stride;
    int unsigned uv_stride;
    int unsigned ir_stride;
    int unsigned width;
    int unsigned height;
    bit ir_plane;
    int unsigned crc_y;
    int unsigned crc_uv;
    int unsigned crc_ir;
  endclass

  // CRC-32 OF IEEE 802.3
  // Written in the standard's MSB-first form with reflected bytes and result,
  // unlike the design's LSB-first four-byte step.
  localparam int unsigned CRC_POLY = 32'h04C11DB7;

  function automatic byte unsigned reflect_byte(input byte unsigned value);
    byte unsigned result;
    result = 0;
    for (int index = 0; index < 8; index++) result[7-index] = value[index];
    return result;
  endfunction

  function automatic int unsigned reflect_word(input int unsigned value);
    int unsigned result;
    result = 0;
    for (int index = 0; index < 32; index++) result[31-index] = value[index];
    return result;
  endfunction

  // Register without the final reflection and inversion, so bytes can be added.
  function automatic int unsigned crc_add(input int unsigned crc, input byte unsigned value);
    crc = crc ^ (32'(reflect_byte(value)) << 24);
    for (int index = 0; index < 8; index++) begin
      crc = crc[31] ? ((crc << 1) ^ CRC_POLY) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic int unsigned crc_final(input int unsigned crc);
    return reflect_word(crc) ^ 32'hFFFFFFFF;
  endfunction

  function automatic int unsigned crc_of_string(input string text);
    int unsigned crc;
    crc = 32'hFFFFFFFF;
    for (int index = 0; index < text.len(); index++) crc = crc_add(crc, text[index]);
    return crc_final(crc);
  endfunction

  function automatic int unsigned crc_add_sample(input int unsigned crc,
                                                 input int unsigned sample);
    logic [15:0] container;
    container = 16'(sample) << 6;
    crc = crc_add(crc, container[7:0]);
    return crc_add(crc, container[15:8]);
  endfunction

  function automatic int signed coef_value(input logic [15:0] coef);
    return int'(shortint'(coef));
  endfunction

  // One component of the colour conversion.
  function automatic int unsigned convert(input out_cfg_t cfg, input int component,
                                          input rgb_disp_t px);
    longint acc;
    longint level;
    acc = longint'(coef_value(cfg.coef[component][0])) * longint'(px.r) +
        longint'(coef_value(cfg.coef[component][1])) * longint'(px.g) +
        longint'(coef_value(cfg.coef[component][2])) * longint'(px.b);
    level = longint'(cfg.offset[component]) + ((acc + 16384) >>> 15);
    if (level < 0) return 0;
    if (level > 1023) return 1023;
    return 32'(level);
  endfunction

  function automatic void put_sample(frame_image image, input addr_t addr,
                                     input int unsigned sample);
    logic [15:0] container;
    container = 16'(sample) << 6;
    image.bytes[addr] = container[7:0];
    image.bytes[addr+1] = container[15:8];
  endfunction

  // Lost stored sums, by UV row and beat: bit 0 for U, bit 1 for V.
  typedef bit [1:0] lost_t[int unsigned][int unsigned];

  // ir holds the IR plane, height / 2 rows of width / 2 samples, and is
  // written only when ir_plane is set.
  function automatic frame_image build_image(input out_cfg_t cfg, input rgb_disp_t pixels[][],
                                             input int unsigned width, input int unsigned height,
                                             input lost_t lost, input int unsigned ir[][],
                                             input bit ir_plane);
    frame_image image;
    int unsigned yuv[][][];
    int unsigned crc_y;
    int unsigned crc_uv;
    int unsigned crc_ir;
    image = new();
    image.y_base = addr_t'(cfg.y_base);
    image.uv_base = addr_t'(cfg.uv_base);
    image.ir_base = addr_t'(cfg.ir_base);
    image.y_stride = cfg.y_stride;
    image.uv_stride = cfg.uv_stride;
    image.ir_stride = cfg.ir_stride;
    image.width = width;
    image.height = height;
    image.ir_plane = ir_plane;

    yuv = new[height];
    for (int unsigned row = 0; row < height; row++) begin
      yuv[row] = new[width];
      for (int unsigned column = 0; column < width; column++) begin
        yuv[row][column] = new[3];
        for (int component = 0; component < 3; component++) begin
          yuv[row][column][component] = convert(cfg, component, pixels[row][column]);
        end
      end
    end

    // LUMA
    // The CRCs follow the samples in address order, so a test whose rows
    // overlap in memory still expects the bytes that were sent.
    crc_y = 32'hFFFFFFFF;
    for (int unsigned row = 0; row < height; row++) begin
      for (int unsigned column = 0; column < width; column++) begin
        put_sample(image, image.y_base + addr_t'(row) * image.y_stride + 2 * column,
                   yuv[row][column][0]);
        crc_y = crc_add_sample(crc_y, yuv[row][column][0]);
      end
    end

    // CHROMA
    crc_uv = 32'hFFFFFFFF;
    for (int unsigned pair_row = 0; pair_row < height / 2; pair_row++) begin
      for (int unsigned beat = 0; beat < width / 2; beat++) begin
        int unsigned upper;
        int unsigned lower;
        int unsigned quad;
        addr_t addr;
        addr = image.uv_base + addr_t'(pair_row) * image.uv_stride + 4 * beat;
        for (int component = 1; component < 3; component++) begin
          upper = yuv[2*pair_row][2*beat][component] + yuv[2*pair_row][2*beat+1][component];
          lower = yuv[2*pair_row+1][2*beat][component] + yuv[2*pair_row+1][2*beat+1][component];
          if (lost.exists(
                  pair_row
              ) && lost[pair_row].exists(
                  beat
              ) && lost[pair_row][beat][component-1]) begin
            upper = lower;
          end
          quad = (upper + lower + 2) >> 2;
          put_sample(image, addr + 2 * addr_t'(component - 1), quad);
          crc_uv = crc_add_sample(crc_uv, quad);
        end
      end
    end

    // INFRARED
    crc_ir = 32'hFFFFFFFF;
    if (ir_plane) begin
      for (int unsigned ir_row = 0; ir_row < height / 2; ir_row++) begin
        for (int unsigned column = 0; column < width / 2; column++) begin
          put_sample(image, image.ir_base + addr_t'(ir_row) * image.ir_stride + 2 * column,
                     ir[ir_row][column]);
          crc_ir = crc_add_sample(crc_ir, ir[ir_row][column]);
        end
      end
    end

    // SIGNATURES
    image.crc_y  = crc_final(crc_y);
    image.crc_uv = crc_final(crc_uv);
    image.crc_ir = crc_final(crc_ir);
    return image;
  endfunction

endpackage
