rtl/sdn/da_sdn.sv
