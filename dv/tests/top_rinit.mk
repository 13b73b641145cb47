TESTS += top_rinit
top_rinit_TOP := svl_top
top_rinit_MODULE := test_top_rinit
top_rinit_PARAMS := P=32
top_rinit_RANDOM_INIT := 1
