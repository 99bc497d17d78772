-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
tb_lve_pid_classifier_if.sv
tb_lve_pid_classifier_pkg.sv
tb_lve_pid_classifier.sv
