rtl/out/da_out_pkg.sv
rtl/out/da_out_csc.sv
rtl/out/da_out_chroma.sv
rtl/out/da_out_writer.sv
rtl/out/da_out_crc.sv
rtl/out/da_out_axi.sv
rtl/out/da_out.sv
