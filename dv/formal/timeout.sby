[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL --top timeout_proof da_pkg.sv da_axi_timeout.sv timeout_proof.sv
prep -top timeout_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/common/da_axi_timeout.sv
timeout_proof.sv
