[options]
mode bmc
depth 12
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top ref_warb_proof da_pkg.sv da_fifo.sv da_ref_pkg.sv da_ref_warb.sv ref_warb_proof.sv
prep -top ref_warb_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_fifo.sv
../../rtl/ref/da_ref_pkg.sv
../../rtl/ref/da_ref_warb.sv
ref_warb_proof.sv
