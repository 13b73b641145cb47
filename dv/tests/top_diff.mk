TESTS += top_diff
top_diff_TOP := svl_top
top_diff_MODULE := test_top_diff
top_diff_PARAMS := P=32
