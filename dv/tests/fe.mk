TESTS += fe fe96
fe_TOP := svl_fe
fe_MODULE := test_fe
fe_PARAMS := P=32
fe_RANDOM_INIT := 1
fe96_TOP := svl_fe
fe96_MODULE := test_fe
fe96_PARAMS := P=96
fe96_RANDOM_INIT := 1
