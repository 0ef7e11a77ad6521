rtl/ctrl/da_regs_pkg.sv
rtl/ctrl/da_regs_table.sv
rtl/ctrl/da_regs_tables.sv
rtl/ctrl/da_regs_sets.sv
rtl/ctrl/da_regs_counters.sv
rtl/ctrl/da_ctrl.sv
rtl/ctrl/da_regs_log.sv
rtl/ctrl/da_regs.sv
