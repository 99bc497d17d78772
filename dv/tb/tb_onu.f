+define+LVE_TB_SK_BACKDOOR
+define+LVE_CFG_ONU
-F ../../rtl/lve.f
-F ../../rtl/lve_macros_sim.f
-F tb_files.f
