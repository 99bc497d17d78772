-F ../../rtl/lve.f
-F ../../rtl/lve_macros_sim.f
-F link.f
