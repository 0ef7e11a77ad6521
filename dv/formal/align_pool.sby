[options]
mode bmc
depth 14
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top align_pool_proof da_pkg.sv da_align_pkg.sv da_secded_enc.sv da_ecc_pair_enc.sv da_fifo.sv da_align_pool.sv align_pool_proof.sv
prep -top align_pool_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/align/da_align_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_ecc_pair_enc.sv
../../rtl/common/da_fifo.sv
../../rtl/align/da_align_pool.sv
align_pool_proof.sv
