rtl/stats/da_stats_pkg.sv
rtl/stats/da_stats_pixel.sv
rtl/stats/da_stats_hist.sv
rtl/stats/da_stats_zone_row.sv
rtl/stats/da_stats_gain.sv
rtl/stats/da_stats_store.sv
rtl/stats/da_stats.sv
