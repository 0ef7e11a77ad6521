rtl/common/da_pkg.sv
rtl/common/da_sample_table_pkg.sv
rtl/common/da_reset_sync.sv
rtl/common/da_skid.sv
rtl/common/da_axi_timeout.sv
rtl/common/da_fifo.sv
rtl/common/da_ram_sp.sv
rtl/common/da_secded_enc.sv
rtl/common/da_secded_dec.sv
rtl/common/da_ecc_pair_enc.sv
rtl/common/da_ecc_pair_dec.sv
rtl/common/da_elastic.sv
rtl/common/da_prot_enc.sv
rtl/common/da_prot_dec.sv
rtl/common/da_ref_enc.sv
rtl/common/da_ref_dec.sv
rtl/common/da_line_store_seen.sv
rtl/common/da_line_store.sv
rtl/common/da_sample_dec.sv
rtl/common/da_sample_enc.sv
