rtl/window/da_window_pkg.sv
rtl/window/da_window.sv
