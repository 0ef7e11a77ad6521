`verilator_config
// The shared package serves every unit, so one unit alone leaves much of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/da_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/da_pkg.sv"
