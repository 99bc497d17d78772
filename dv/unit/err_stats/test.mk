TESTS += err_stats
err_stats_FILES := dv/unit/err_stats/err_stats.f
err_stats_TOP := tb_lve_err_stats
err_stats_SEEDS := 1 2 3
