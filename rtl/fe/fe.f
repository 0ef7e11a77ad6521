rtl/fe/da_fe_pkg.sv
rtl/fe/da_fe_store.sv
rtl/fe/da_fe_taps.sv
rtl/fe/da_fe_dpc.sv
rtl/fe/da_lsc_table.sv
rtl/fe/da_lsc.sv
rtl/fe/da_fe.sv
