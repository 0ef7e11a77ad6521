`verilator_config
// Format limits kept in the package for the testbench and for units of later releases.
lint_off -rule UNUSEDPARAM -file "*rtl/common/da_pkg.sv"
// The synchronizer's first stage feeds its second as data, and the second is the block's
// asynchronous reset. That is the intended structure, not a reset used as data.
lint_off -rule SYNCASYNCNET -file "*rtl/common/da_reset_sync.sv"
