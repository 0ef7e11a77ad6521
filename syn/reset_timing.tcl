# Time recovery and removal once placement has buffered the reset net
unset_path_exceptions -from [get_ports rst_n]
