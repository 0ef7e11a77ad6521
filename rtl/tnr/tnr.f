rtl/tnr/da_tnr_pkg.sv
rtl/tnr/da_tnr_blend.sv
rtl/tnr/da_tnr.sv
