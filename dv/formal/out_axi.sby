[tasks]
limits
beats
order
frames

[options]
limits: mode bmc
limits: depth 24
beats: mode bmc
order: mode bmc
frames: mode bmc
beats: depth 11
order: depth 11
frames: depth 13
timeout 600

[engines]
limits: abc bmc3
beats: abc bmc3
order: abc bmc3
frames: abc bmc3

[script]
limits: read_slang -D FORMAL -D LIMITS --top out_axi_proof da_pkg.sv da_out_pkg.sv da_fifo.sv da_out_axi.sv out_axi_proof.sv
beats: read_slang -D FORMAL -D BEATS --top out_axi_proof da_pkg.sv da_out_pkg.sv da_fifo.sv da_out_axi.sv out_axi_proof.sv
order: read_slang -D FORMAL -D ORDER --top out_axi_proof da_pkg.sv da_out_pkg.sv da_fifo.sv da_out_axi.sv out_axi_proof.sv
frames: read_slang -D FORMAL -D FRAMES --top out_axi_proof da_pkg.sv da_out_pkg.sv da_fifo.sv da_out_axi.sv out_axi_proof.sv
prep -top out_axi_proof

[files]
../../rtl/common/da_pkg.sv
../../rtl/out/da_out_pkg.sv
../../rtl/common/da_fifo.sv
../../rtl/out/da_out_axi.sv
out_axi_proof.sv
