TESTS += top_reset
top_reset_TOP := svl_top
top_reset_MODULE := test_top_reset
top_reset_PARAMS := P=32
