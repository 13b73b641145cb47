TESTS += eq_cma eq_cma96
eq_cma_TOP := svl_eq
eq_cma_MODULE := test_eq_cma
eq_cma_PARAMS := P=32
eq_cma96_TOP := svl_eq
eq_cma96_MODULE := test_eq_cma
eq_cma96_PARAMS := P=96
