TESTS += eq45
eq45_TOP := svl_eq
eq45_MODULE := test_eq45
eq45_PARAMS := P=32
