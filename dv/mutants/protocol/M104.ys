delete t:da_ram_sp*
delete -port o:out_*
expose w:wide_s1
