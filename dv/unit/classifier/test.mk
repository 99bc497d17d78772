TESTS += classifier
classifier_FILES := dv/unit/classifier/classifier.f
classifier_TOP := tb_lve_pid_classifier
classifier_SEEDS := 1 2 3
