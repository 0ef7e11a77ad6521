`verilator_config
// The reference master is idle in this release, so its response inputs are unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/da_top.sv" -match "*m_ref_*"
// Format limits kept in the package for the testbench and for units of later releases.
lint_off -rule UNUSEDPARAM -file "*rtl/common/da_pkg.sv"
