+define+LVE_TB_SK_BACKDOOR
+define+LVE_CFG_DEFAULT
-F ../../rtl/lve.f
-F ../../rtl/lve_macros_sim.f
-F tb_files.f
