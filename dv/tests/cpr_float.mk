TESTS += cpr_float cpr_float96
cpr_float_TOP := svl_cpr
cpr_float_MODULE := test_cpr_float
cpr_float_PARAMS := P=32
cpr_float96_TOP := svl_cpr
cpr_float96_MODULE := test_cpr_float
cpr_float96_PARAMS := P=96
