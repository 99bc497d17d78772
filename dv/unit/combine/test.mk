TESTS += combine
combine_FILES := dv/unit/combine/combine.f
combine_TOP := tb_lve_combine
combine_SEEDS := 1 2 3
