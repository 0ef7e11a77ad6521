[tasks]
depth3
depth4

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=3 --top fifo_proof da_fifo.sv tracked_word.sv fifo_proof.sv
depth4: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=4 --top fifo_proof da_fifo.sv tracked_word.sv fifo_proof.sv
prep -top fifo_proof

[files]
../../rtl/common/da_fifo.sv
tracked_word.sv
fifo_proof.sv
