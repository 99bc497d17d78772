+define+LVE_UNIT_CFG=LVE_CFG_25G
-F ../../rtl/lve.f
