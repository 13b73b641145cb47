TESTS += cpr cpr96
cpr_TOP := svl_cpr
cpr_MODULE := test_cpr
cpr_PARAMS := P=32
cpr96_TOP := svl_cpr
cpr96_MODULE := test_cpr
cpr96_PARAMS := P=96
