[tasks]
code11_6
code16_11
code18_12
code39_32
code47_40

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
code11_6: read_slang -D FORMAL -G DATA_W=6 -G CODE_W=11 --top secded_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv secded_reference.sv secded_proof.sv
code16_11: read_slang -D FORMAL -G DATA_W=11 -G CODE_W=16 --top secded_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv secded_reference.sv secded_proof.sv
code18_12: read_slang -D FORMAL -G DATA_W=12 -G CODE_W=18 --top secded_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv secded_reference.sv secded_proof.sv
code39_32: read_slang -D FORMAL -G DATA_W=32 -G CODE_W=39 --top secded_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv secded_reference.sv secded_proof.sv
code47_40: read_slang -D FORMAL -G DATA_W=40 -G CODE_W=47 --top secded_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv secded_reference.sv secded_proof.sv
prep -top secded_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_secded_dec.sv
secded_reference.sv
secded_proof.sv
