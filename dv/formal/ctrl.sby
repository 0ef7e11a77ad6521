[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ctrl_proof da_pkg.sv da_ctrl.sv ctrl_proof.sv
prep -top ctrl_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/ctrl/da_ctrl.sv
ctrl_proof.sv
