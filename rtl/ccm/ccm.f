rtl/ccm/da_ccm.sv
