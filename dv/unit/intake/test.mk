TESTS += intake
intake_FILES := dv/unit/intake/intake.f
intake_TOP := tb_lve_intake
intake_SEEDS := 1 2 3
