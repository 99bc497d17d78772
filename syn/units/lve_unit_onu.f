+define+LVE_UNIT_CFG=LVE_CFG_ONU
-F ../../rtl/lve.f
