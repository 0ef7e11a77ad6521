[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ref_frames_proof da_pkg.sv da_fifo.sv da_ref_pkg.sv da_ref_frames.sv ref_frames_proof.sv
prep -top ref_frames_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_fifo.sv
../../rtl/ref/da_ref_pkg.sv
../../rtl/ref/da_ref_frames.sv
ref_frames_proof.sv
