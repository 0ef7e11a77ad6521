rtl/demosaic/da_demosaic.sv
