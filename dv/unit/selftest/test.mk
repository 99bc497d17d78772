TESTS += selftest
selftest_FILES := dv/unit/selftest/selftest.f
selftest_TOP := tb_lve_selftest
selftest_SEEDS := 1 2 3
