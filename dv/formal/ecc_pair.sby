[tasks]
code16_11
code18_12
code47_40

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
code16_11: read_slang -D FORMAL -G DATA_W=11 -G CODE_W=16 --top ecc_pair_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_ecc_pair_enc.sv da_ecc_pair_dec.sv secded_reference.sv ecc_pair_proof.sv
code18_12: read_slang -D FORMAL -G DATA_W=12 -G CODE_W=18 --top ecc_pair_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_ecc_pair_enc.sv da_ecc_pair_dec.sv secded_reference.sv ecc_pair_proof.sv
code47_40: read_slang -D FORMAL -G DATA_W=40 -G CODE_W=47 --top ecc_pair_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_ecc_pair_enc.sv da_ecc_pair_dec.sv secded_reference.sv ecc_pair_proof.sv
prep -top ecc_pair_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_secded_dec.sv
../../rtl/common/da_ecc_pair_enc.sv
../../rtl/common/da_ecc_pair_dec.sv
secded_reference.sv
ecc_pair_proof.sv
