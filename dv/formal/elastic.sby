[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -G WIDTH=8 -G DEPTH=3 --top elastic_proof da_pkg.sv da_secded_enc.sv da_secded_dec.sv da_ecc_pair_enc.sv da_ecc_pair_dec.sv da_fifo.sv da_skid.sv da_elastic.sv tracked_word.sv elastic_proof.sv
prep -top elastic_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_secded_dec.sv
../../rtl/common/da_ecc_pair_enc.sv
../../rtl/common/da_ecc_pair_dec.sv
../../rtl/common/da_fifo.sv
../../rtl/common/da_skid.sv
../../rtl/common/da_elastic.sv
tracked_word.sv
elastic_proof.sv
