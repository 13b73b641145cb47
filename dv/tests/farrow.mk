TESTS += farrow
farrow_TOP := svl_farrow
farrow_MODULE := test_farrow
farrow_PARAMS := MU_W=12
