[tasks]
yuv
ir

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
yuv: read_slang -D FORMAL --top out_writer_proof da_pkg.sv da_out_pkg.sv da_secded_enc.sv da_secded_dec.sv da_ecc_pair_enc.sv da_ecc_pair_dec.sv da_fifo.sv da_out_writer.sv out_writer_proof.sv
ir: read_slang -D FORMAL -D IR_WRITER --top out_writer_proof da_pkg.sv da_out_pkg.sv da_secded_enc.sv da_secded_dec.sv da_ecc_pair_enc.sv da_ecc_pair_dec.sv da_fifo.sv da_out_writer.sv out_writer_proof.sv
prep -top out_writer_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/out/da_out_pkg.sv
../../rtl/common/da_secded_enc.sv
../../rtl/common/da_secded_dec.sv
../../rtl/common/da_ecc_pair_enc.sv
../../rtl/common/da_ecc_pair_dec.sv
../../rtl/common/da_fifo.sv
../../rtl/out/da_out_writer.sv
out_writer_proof.sv
