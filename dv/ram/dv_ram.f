+incdir+dv/ram
dv/ram/fakeram7_2048x39.sv
dv/ram/fakeram7_256x256.sv
dv/ram/fakeram7_256x32.sv
dv/ram/fakeram7_256x34.sv
dv/ram/fakeram7_64x21.sv
