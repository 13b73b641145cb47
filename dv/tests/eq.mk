TESTS += eq eq96
eq_TOP := svl_eq
eq_MODULE := test_eq
eq_PARAMS := P=32
eq96_TOP := svl_eq
eq96_MODULE := test_eq
eq96_PARAMS := P=96
