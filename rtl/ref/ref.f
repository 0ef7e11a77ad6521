rtl/ref/da_ref_pkg.sv
rtl/ref/da_ref_cache.sv
rtl/ref/da_ref_read.sv
rtl/ref/da_ref_col.sv
rtl/ref/da_ref_frames.sv
rtl/ref/da_ref_write.sv
rtl/ref/da_ref_warb.sv
rtl/ref/da_ref_scrub.sv
rtl/ref/da_ref_dma.sv
