[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ref_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_prot_enc.sv da_prot_dec.sv da_ref_enc.sv da_ref_dec.sv secded_reference.sv ref_proof.sv
prep -top ref_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_secded_dec.sv
../../rtl/common/da_prot_enc.sv
../../rtl/common/da_prot_dec.sv
../../rtl/common/da_ref_enc.sv
../../rtl/common/da_ref_dec.sv
secded_reference.sv
ref_proof.sv
