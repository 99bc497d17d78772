-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
tb_lve_port_merge_bench.sv
tb_lve_port_merge.sv
