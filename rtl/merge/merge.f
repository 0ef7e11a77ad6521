rtl/merge/da_merge_lane.sv
rtl/merge/da_merge.sv
