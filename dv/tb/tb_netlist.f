+define+LVE_CFG_LAYOUT
+define+LVE_NETLIST
-F ../gate/cells.f
../../rtl/lve_pkg.sv
-F ../../rtl/lve_macros_sim.f
-F tb_files.f
