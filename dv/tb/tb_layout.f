+define+LVE_TB_SK_BACKDOOR
+define+LVE_CFG_LAYOUT
-F ../../rtl/lve.f
-F ../../rtl/lve_macros_sim.f
-F tb_files.f
