rtl/demosaic/da_demosaic_rgbir.sv
rtl/demosaic/da_demosaic.sv
