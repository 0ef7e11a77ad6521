rtl/align/da_align_pkg.sv
rtl/align/da_align_check.sv
rtl/align/da_align_pool.sv
rtl/align/da_align_read.sv
rtl/align/da_align.sv
