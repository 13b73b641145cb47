TESTS += top
top_TOP := svl_top
top_MODULE := test_top
top_PARAMS := P=32
