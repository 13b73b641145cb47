TESTS += top_step
top_step_TOP := svl_top
top_step_MODULE := test_top_step_rearm
top_step_PARAMS := P=32
