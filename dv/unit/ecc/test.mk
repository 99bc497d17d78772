TESTS += ecc
ecc_FILES := dv/unit/ecc/ecc.f
ecc_TOP := tb_lve_ecc
ecc_SEEDS := 1 2 3
