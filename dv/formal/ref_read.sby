[tasks]
limits
tiles

[options]
limits: mode bmc
limits: depth 24
tiles: mode bmc
tiles: depth 14
timeout 600

[engines]
limits: abc bmc3
tiles: abc bmc3

[script]
limits: read_slang -D FORMAL -D LIMITS --top ref_read_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_prot_dec.sv da_ref_dec.sv da_ref_pkg.sv da_ref_read.sv ref_read_proof.sv
tiles: read_slang -D FORMAL --top ref_read_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_prot_dec.sv da_ref_dec.sv da_ref_pkg.sv da_ref_read.sv ref_read_proof.sv
prep -top ref_read_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_secded_dec.sv
../../rtl/common/da_prot_dec.sv
../../rtl/common/da_ref_dec.sv
../../rtl/ref/da_ref_pkg.sv
../../rtl/ref/da_ref_read.sv
ref_read_proof.sv
