TESTS += top_noise_start
top_noise_start_TOP := svl_top
top_noise_start_MODULE := test_top_noise_start
top_noise_start_PARAMS := P=32
