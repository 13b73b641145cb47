TESTS += top_bittrue
top_bittrue_TOP := svl_top
top_bittrue_MODULE := test_top_bittrue
top_bittrue_PARAMS := P=32
