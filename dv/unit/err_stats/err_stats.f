-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
tb_lve_err_stats_bench.sv
tb_lve_err_stats.sv
