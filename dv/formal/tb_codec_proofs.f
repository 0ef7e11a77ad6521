rtl/common/da_pkg.sv
rtl/common/da_secded_enc.sv
rtl/common/da_secded_dec.sv
rtl/common/da_ecc_pair_enc.sv
rtl/common/da_ecc_pair_dec.sv
rtl/common/da_prot_enc.sv
rtl/common/da_prot_dec.sv
rtl/common/da_ref_enc.sv
rtl/common/da_ref_dec.sv
dv/formal/secded_reference.sv
dv/formal/secded_proof.sv
dv/formal/ecc_pair_proof.sv
dv/formal/prot_proof.sv
dv/formal/ref_proof.sv
dv/checkers/da_codec_checker.sv
dv/formal/tb_codec_proofs.sv
